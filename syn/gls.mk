# Gate-level simulation of the sensor-port netlist that `make synth-sensor-port` writes
# ($(SYN_BUILD)/sensor_port/netlist.v: ASAP7 RVT cells, the RAM and register-file macros,
# the integrated clock gates). Run that target first with the same BUILD; a missing
# netlist fails, as does a build error, a run that does not finish or a missing pass line.
# The macros and the clock gate take the project's models (dv/tech/asap7); zero delay, no
# SDF: timing is the synthesis and layout checks' part.
#   make gls-reset  Icarus Verilog, the platform's RVT cell models: every flop starts
#                   unknown, reset and release (dv/gls/vg_gls_reset_tb.v), then every
#                   control output of vg_mac_top must be 0 or 1 and one APB read of ID
#                   must answer the register map's value; each unknown output is printed.
#   make gls-test   Verilator, the netlist with every cell flattened to its Liberty function
#                   (syn/gls_flat.tcl), in the top-level testbench (VG_GLS), running
#                   GLS_TEST (a sensor-port loopback test) on its suite seed from random
#                   initial state (the suite's flags, so the netlist's flops start random
#                   too; the power-on reset starts in test mode, see vg_tb_top); it
#                   passes only with its own pass line and no error line. Not
#                   checked at gate level: the bound checkers of
#                   dv/assert (they bind to RTL modules), the MAC merge probe bind and the
#                   hierarchical probes and coverage-monitor design events of vg_tb_top
#                   (internal names; tests that read them cannot run on the netlist); the
#                   test's own scoreboards, line monitor, model and counter checks all run.
.PHONY: gls-reset gls-test
IVERILOG    ?= iverilog
VVP         ?= vvp
GLS_DIR      = $(BUILD)/gls
GLS_NETLIST  = $(SYN_BUILD)/sensor_port/netlist.v
GLS_TIMEOUT ?= 3600
GLS_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_V   = $(addprefix $(GLS_CELLS)/asap7sc7p5t_,AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v \
               OA_RVT_TT_201020.v SIMPLE_RVT_TT_201020.v) $(GLS_CELLS)/empty.v
GLS_SEQ_V    = $(GLS_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v
GLS_ICG     := ICGx1_ASAP7_75t_R
GLS_MODELS  := $(sort $(wildcard dv/tech/asap7/*.v))
GLS_TEST    ?= top_sp10_loopback
GLS_SEED    ?= 201

gls_netlist_check = test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set (OpenROAD flow)"; \
  exit 1; }; test -s $(GLS_NETLIST) || { echo "$(1): FAIL, no netlist $(GLS_NETLIST) (run \
  make synth-sensor-port BUILD=$(BUILD))"; exit 1; }

# The platform's sequential models without the clock gate, whose project model takes its
# place (Icarus refuses a module defined twice); every cell file is a library, so only the
# cells the netlist uses are elaborated.
gls-reset:
	@$(call gls_netlist_check,gls-reset)
	@mkdir -p $(GLS_DIR)
	@awk '/^module $(GLS_ICG) /{skip = 1} !skip {print} skip && /^endmodule/ {skip = 0}' \
	  $(GLS_SEQ_V) > $(GLS_DIR)/asap7_seq_rvt_no_icg.v
	@echo "iverilog: sensor-port netlist, reset check"
	@$(IVERILOG) -g2005 -s vg_gls_reset_tb -I rtl/include/cfg_sensor_port \
	  -o $(GLS_DIR)/reset.vvp dv/gls/vg_gls_reset_tb.v $(GLS_NETLIST) \
	  $(addprefix -l ,$(GLS_CELL_V) $(GLS_DIR)/asap7_seq_rvt_no_icg.v $(GLS_MODELS)) \
	  > $(GLS_DIR)/reset_build.log 2>&1 || \
	  { grep -v "^.*: sorry: ifnone" $(GLS_DIR)/reset_build.log | tail -n 20; \
	    echo "gls-reset: FAIL, iverilog"; exit 1; }
	@rc=0; timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1 \
	  || rc=$$?; \
	  grep -E "\] unknown |data outputs|APB read|^GLS-RESET" $(GLS_DIR)/reset.log || true; \
	  test $$rc -eq 0 || { tail -n 5 $(GLS_DIR)/reset.log; \
	    echo "gls-reset: FAIL, vvp exit $$rc$$(test $$rc -ne 124 || \
	      echo ", time-out after $(GLS_TIMEOUT) s")"; exit 1; }
	@grep -q "^GLS-RESET PASS" $(GLS_DIR)/reset.log || { echo "gls-reset: FAIL"; exit 1; }
	@echo "gls-reset: pass"

GLS_TB_DIR = $(GLS_DIR)/sensor_port_tb
gls-test:
	@$(call gls_netlist_check,gls-test)
	@mkdir -p $(GLS_TB_DIR)
	@echo "yosys: sensor-port netlist flattened to Liberty functions"
	@VG_TOP=$(TOP) VG_NETLIST=$(GLS_NETLIST) VG_OUT=$(GLS_DIR)/vg_mac_top_flat.v \
	  VG_CELL_LIBS="$(filter-out $(addprefix %/,$(addsuffix .lib,$(SYN_MACROS))),$(SYN_LIBS))" \
	  VG_MACRO_LIBS="$(filter $(addprefix %/,$(addsuffix .lib,$(SYN_MACROS))),$(SYN_LIBS))" \
	  VG_ICG_CELLS=$(GLS_ICG) $(SYN_NICE) $(YOSYS) -q -l $(GLS_DIR)/flat.log -c syn/gls_flat.tcl
	@echo "verilator build: top-level testbench on the sensor-port netlist"
	@$(VERILATOR) $(VL_SIM_FLAGS) --coverage-user +define+VG_GLS \
	  +incdir+rtl/include +incdir+rtl/include/cfg_sensor_port $(GLS_DIR)/vg_mac_top_flat.v \
	  $(addprefix -v ,$(GLS_MODELS)) $(TOP_TB_INC) \
	  $(filter-out dv/tests/top/vg_test_mm_probe.sv,$(TOP_TB_SRCS)) $(TOP_TB_DPI) -LDFLAGS -lz \
	  --top-module vg_tb_top --timescale 1ps/1fs -Wno-TIMESCALEMOD --Mdir $(GLS_TB_DIR) \
	  -o Vvg_tb_top > $(GLS_TB_DIR)/build.log 2>&1 || \
	  { tail -n 30 $(GLS_TB_DIR)/build.log; echo "gls-test: FAIL, verilator build"; exit 1; }
	@echo "gls-test: $(GLS_TEST), seed $(GLS_SEED)"
	@rc=0; timeout $(GLS_TIMEOUT) $(GLS_TB_DIR)/Vvg_tb_top $(VL_RUN_FLAGS) \
	  +verilator+seed+$(GLS_SEED) +test=$(GLS_TEST) \
	  +verilator+coverage+file+$(GLS_TB_DIR)/coverage.dat > $(GLS_DIR)/$(GLS_TEST).log 2>&1 \
	  || rc=$$?; test $$rc -eq 0 || { tail -n 10 $(GLS_DIR)/$(GLS_TEST).log; \
	    echo "gls-test: FAIL, exit $$rc$$(test $$rc -ne 124 || \
	      echo ", time-out after $(GLS_TIMEOUT) s")"; exit 1; }
	@if grep -qE "ERROR|%Error|^FAIL" $(GLS_DIR)/$(GLS_TEST).log; then \
	  grep -m 10 -E "ERROR|%Error|^FAIL" $(GLS_DIR)/$(GLS_TEST).log; \
	  echo "gls-test: FAIL, errors in $(GLS_DIR)/$(GLS_TEST).log"; exit 1; fi
	@grep -q "^PASS $(GLS_TEST)" $(GLS_DIR)/$(GLS_TEST).log || \
	  { tail -n 5 $(GLS_DIR)/$(GLS_TEST).log; echo "gls-test: FAIL, no pass line"; exit 1; }
	@echo "gls-test: PASS $(GLS_TEST) on the sensor-port netlist"
