// pwr_if: signals of the power unit test bench: the clock-gate controller (ctl_*), the
// quiesce sequencer (qsc_*) and the APB bridge (apb_*, with the core-side register port).
interface pwr_if;
  logic        clk_core;
  logic        clk_host;
  logic        rst_core_n;
  logic        rst_host_n;
  int unsigned cyc;  // core cycles since time zero
  // ---- vg_pwr_ctl ----
  logic        ctl_gate_en;
  logic [ 5:0] ctl_idle_cycles;
  logic [ 6:0] ctl_force_on;
  logic        ctl_qsc_gate;
  logic [ 6:0] ctl_idle;
  logic        ctl_wake_host;
  logic        ctl_wake_rx;
  logic        ctl_wake_fault;
  logic        ctl_wake_qsc;
  logic        ctl_reg_req;
  logic        ctl_reg_rsp_done;
  logic [ 6:0] ctl_reg_units;
  logic        ctl_sched_sleep;
  logic [ 1:0] ctl_ra_ins;
  logic [ 1:0] ctl_ra_del;
  logic [ 1:0] ctl_ra_ins_d2;
  logic [ 1:0] ctl_ra_del_d2;
  logic [ 6:0] ctl_cg_en;
  logic [ 6:0] ctl_gated;
  // ---- vg_pwr_qsc ----
  logic        qsc_req;
  logic        qsc_accept;
  logic        qsc_deny;
  logic        qsc_wake;
  logic        qsc_en;
  logic        qsc_drain;
  logic [23:0] qsc_limit;
  logic        qsc_stop;
  logic        qsc_hold;
  logic        qsc_stopped;
  logic        qsc_paused;
  logic        qsc_gate;
  logic [ 6:0] qsc_gated;
  logic        qsc_wake_rx;
  logic        qsc_reg_write;
  logic        qsc_quiesced;
  logic        qsc_busy;
  logic [ 1:0] qsc_reason;
  logic        qsc_evt_quiesce;
  logic        qsc_evt_wake;
  // ---- vg_pwr_apb ----
  logic        apb_psel;
  logic        apb_penable;
  logic        apb_pwrite;
  logic [15:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [ 3:0] apb_pstrb;
  logic        apb_pready;
  logic [31:0] apb_prdata;
  logic        apb_pslverr;
  logic        req_valid;
  logic        req_write;
  logic [15:0] req_addr;
  logic [31:0] req_wdata;
  logic [ 3:0] req_strb;
  logic        rsp_valid;
  logic        rsp_ready;
  logic [31:0] rsp_rdata;
  logic        rsp_err;
  logic        evt_apb_timeout;
endinterface
