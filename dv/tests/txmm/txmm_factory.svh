// txmm_factory: maps +TEST=<name> (the make target test-<name>) to a test of the suite.
class txmm_factory;
  static function txmm_test_base create(string name, virtual txmm_if vif);
    case (name)
      "txmm_merge": begin
        txmm_test_merge t = new(name, vif);
        return t;
      end
      "txmm_points": begin
        txmm_test_points t = new(name, vif);
        return t;
      end
      "txmm_hold": begin
        txmm_test_hold t = new(name, vif);
        return t;
      end
      "txmm_verify_ok", "txmm_verify_fail": begin
        txmm_test_verify t = new(name, vif);
        t.responder = (name == "txmm_verify_ok");
        return t;
      end
      "txmm_fc_pause", "txmm_fc_pfc", "txmm_fc_preempt": begin
        txmm_test_fc t = new(name, vif);
        return t;
      end
      "txmm_link_flap": begin
        txmm_test_link_flap t = new(name, vif);
        return t;
      end
      "txmm_adv": begin
        txmm_test_adv t = new(name, vif);
        return t;
      end
      "txmm_txen": begin
        txmm_test_txen t = new(name, vif);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
