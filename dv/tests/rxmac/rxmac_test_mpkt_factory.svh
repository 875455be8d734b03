// rxmac_test_mpkt_factory: maps +TEST=<name> to an mPacket test of the RX MAC.
class rxmac_test_mpkt_factory;
  static function rxmac_test_mpkt_base create(string name, virtual rxmac_test_mpkt_if vif);
    case (name)
      "rxmac_mpkt_good": begin
        rxmac_test_mpkt_good t = new(name, vif);
        return t;
      end
      "rxmac_mpkt_errors": begin
        rxmac_test_mpkt_errors t = new(name, vif);
        return t;
      end
      "rxmac_mpkt_verify": begin
        rxmac_test_mpkt_verify t = new(name, vif);
        return t;
      end
      "rxmac_mpkt_reasm": begin
        rxmac_test_mpkt_reasm t = new(name, vif);
        return t;
      end
      "rxmac_mpkt_cutlen": begin
        rxmac_test_mpkt_cutlen t = new(name, vif);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
