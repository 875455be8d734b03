# Statistics unit tests (class-based, one build for both): vg_stat_top with its bound
# checkers and the common cells' checkers, against the counter model in dv/tests/stat
# written from the unit page's counting rules. stat_rate drives both directions at the
# highest record rate with window reads and snapshots under traffic; stat_clear covers
# clear-all, clear-on-read, the first snapshot and reset under traffic.
STAT_TESTS := stat_rate stat_clear
TEST_NAMES += $(STAT_TESTS)
STAT_BIN   := $(BUILD)/stat/tb_stat
STAT_SRCS  := $(wildcard rtl/stat/* rtl/common/generic/*.v $(RTL_INC_DEPS) \
              dv/assert/common/*.sv dv/assert/stat/*.sv dv/tests/stat/*)
STAT_FLAGS := +incdir+rtl/include +incdir+rtl/include/cfg_gateway +incdir+dv/tests/stat \
              -f rtl/common/common.f -f rtl/stat/stat.f \
              $(sort $(wildcard dv/assert/common/*.sv dv/assert/stat/*.sv)) \
              dv/tests/stat/stat_if.sv dv/tests/stat/stat_pkg.sv dv/tests/stat/tb_stat.sv \
              --top-module tb_stat --timescale 1ns/1ps

$(STAT_BIN): $(STAT_SRCS)
	@mkdir -p $(BUILD)/stat $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(STAT_FLAGS) --Mdir $(BUILD)/stat -o tb_stat \
	  > $(BUILD)/logs/stat_build.log 2>&1 || (tail -n 30 $(BUILD)/logs/stat_build.log; exit 1)

# stat_run(test name, seed)
stat_run = $(STAT_BIN) $(VL_RUN_FLAGS) +verilator+seed+$(2) +TEST=$(1)

.PHONY: $(addprefix test-,$(STAT_TESTS))
test-stat_rate: $(STAT_BIN)
	$(call run_test,stat_rate,$(call stat_run,stat_rate,1201))
test-stat_clear: $(STAT_BIN)
	$(call run_test,stat_clear,$(call stat_run,stat_clear,1202))
# stat_snap_read: snapshot reads issued while the snapshot copy is busy (written for a
# mutant of dv/mutants/mutants.tsv that the other two tests missed).
STAT_TESTS += stat_snap_read
TEST_NAMES += stat_snap_read
.PHONY: test-stat_snap_read
test-stat_snap_read: $(STAT_BIN)
	$(call run_test,stat_snap_read,$(call stat_run,stat_snap_read,1203))
# stat_port_evt: the port event vector, the selector's overruns and the maximum-SDU
# discards (reason 5), single, coincident and under full-rate traffic.
STAT_TESTS += stat_port_evt
TEST_NAMES += stat_port_evt
.PHONY: test-stat_port_evt
test-stat_port_evt: $(STAT_BIN)
	$(call run_test,stat_port_evt,$(call stat_run,stat_port_evt,1204))
