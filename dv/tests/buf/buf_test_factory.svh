// buf_test_factory: maps +TEST=<kind> to a test class; +NAME=<name> is the make target's
// test name printed on the result line.
class buf_test_factory;
  static function buf_test_base create(string kind, buf_cfg cfg, virtual buf_if vif);
    string name;
    if (!$value$plusargs("NAME=%s", name)) name = kind;
    case (kind)
      "random": begin
        buf_test_random t = new(name, cfg, vif);
        return t;
      end
      "full": begin
        buf_test_full t = new(name, cfg, vif);
        return t;
      end
      "quota": begin
        buf_test_quota t = new(name, cfg, vif);
        return t;
      end
      "reset": begin
        buf_test_reset t = new(name, cfg, vif);
        return t;
      end
      "abort": begin
        buf_test_abort t = new(name, cfg, vif);
        return t;
      end
      "pace": begin
        buf_test_pace t = new(name, cfg, vif);
        return t;
      end
      "stream": begin
        buf_test_stream t = new(name, cfg, vif);
        return t;
      end
      default: return null;
    endcase
  endfunction
endclass
