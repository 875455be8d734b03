// txfr_os_time: the egress time that the framer bench's time-stamp unit stand-in returns
// for the n-th early start-of-frame event after reset. The fractions cover 0, 1, 0xFFFF
// and spread values, so that the correctionField add meets every carry case.
function automatic void txfr_os_time(input int unsigned n, output logic [47:0] sec,
                                     output logic [29:0] ns, output logic [15:0] frac);
  sec = 48'h1234_5678_0000 + 48'(n);
  ns  = 30'((64'(n) * 64'd7_654_321) % 64'd1_000_000_000);
  case (n % 4)
    0:       frac = 16'hFFFF;
    1:       frac = 16'h0001;
    2:       frac = 16'h0000;
    default: frac = 16'((n * 40503) ^ 16'h5A5A);
  endcase
endfunction
