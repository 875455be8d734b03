// txfr_os_mpkt_frame: an mPacket of the preemptable one-step test. It is driven with the
// host's octets (payload, prefix) and expected on the line with the octets of its frame
// after the one-step rewrite (os_payload, os_prefix): the mCRC and the final FCS of the
// MAC merge model then cover the new octets.
class txfr_os_mpkt_frame extends txfr_test_mpkt_frame;
  byte unsigned os_payload[$];
  byte unsigned os_prefix[$];

  virtual function void expected(ref byte unsigned d[$], ref bit c[$]);
    byte unsigned keep_payload[$] = payload;
    byte unsigned keep_prefix [$] = prefix;
    payload = os_payload;
    prefix  = os_prefix;
    super.expected(d, c);
    payload = keep_payload;
    prefix  = keep_prefix;
  endfunction
endclass
