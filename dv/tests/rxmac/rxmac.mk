# RX MAC unit tests (class-based, one build shared by every test of the suite). Expected
# frames, status and counters come from the independent model in dv/tests/rxmac written
# from the specification, the FCS from zlib's crc32 (DPI-C), never from the RTL.
RXMAC_TESTS := rxmac_good rxmac_errors rxmac_oversize rxmac_strip rxmac_rxen rxmac_reset \
               rxmac_fc_pause rxmac_fc_pfc rxmac_lencheck rxmac_jabber
TEST_NAMES  += $(RXMAC_TESTS)
RXMAC_BIN   := $(BUILD)/rxmac/tb_rxmac
RXMAC_SRCS  := $(wildcard rtl/rxmac/*.v rtl/common/generic/*.v \
               $(RTL_INC_DEPS) dv/assert/common/*.sv \
               dv/assert/rxmac/*.sv dv/tests/rxmac/* dv/dpi/vg_zlib_dpi.c)

RXMAC_FLAGS := +incdir+rtl/include +incdir+rtl/include/cfg_gateway +incdir+dv/tests/rxmac \
               -f rtl/common/common.f -f rtl/rxmac/rxmac.f \
               $(sort $(wildcard dv/assert/common/*.sv dv/assert/rxmac/*.sv)) \
               dv/tests/rxmac/rxmac_if.sv dv/tests/rxmac/rxmac_pkg.sv \
               dv/tests/rxmac/tb_rxmac.sv dv/dpi/vg_zlib_dpi.c -LDFLAGS -lz \
               --top-module tb_rxmac --timescale 1ns/1ps

$(RXMAC_BIN): $(RXMAC_SRCS)
	@mkdir -p $(BUILD)/rxmac $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(RXMAC_FLAGS) --Mdir $(BUILD)/rxmac -o tb_rxmac \
	  > $(BUILD)/logs/rxmac_build.log 2>&1 || (tail -n 30 $(BUILD)/logs/rxmac_build.log; exit 1)

# rxmac_run(test, seed)
rxmac_run = $(RXMAC_BIN) $(VL_RUN_FLAGS) +verilator+seed+$(2) +TEST=$(1)

.PHONY: $(addprefix test-,$(RXMAC_TESTS))
test-rxmac_good: $(RXMAC_BIN)
	$(call run_test,rxmac_good,$(call rxmac_run,rxmac_good,61))
test-rxmac_errors: $(RXMAC_BIN)
	$(call run_test,rxmac_errors,$(call rxmac_run,rxmac_errors,62))
test-rxmac_oversize: $(RXMAC_BIN)
	$(call run_test,rxmac_oversize,$(call rxmac_run,rxmac_oversize,63))
# frames over the maximum: oversize (good FCS) or jabber (bad FCS, PHY error), the FCS
# and length over every octet received; FCS strip of cut and short frames
test-rxmac_jabber: $(RXMAC_BIN)
	$(call run_test,rxmac_jabber,$(call rxmac_run,rxmac_jabber,73))
test-rxmac_strip: $(RXMAC_BIN)
	$(call run_test,rxmac_strip,$(call rxmac_run,rxmac_strip,64))
test-rxmac_rxen: $(RXMAC_BIN)
	$(call run_test,rxmac_rxen,$(call rxmac_run,rxmac_rxen,65))
test-rxmac_reset: $(RXMAC_BIN)
	$(call run_test,rxmac_reset,$(call rxmac_run,rxmac_reset,66))
# MAC control decode, pause timers and the Length/Type check (expected values from the
# specification: quanta x 8 cycles, frames built from the standards' layout, FCS by zlib)
test-rxmac_fc_pause: $(RXMAC_BIN)
	$(call run_test,rxmac_fc_pause,$(call rxmac_run,rxmac_fc_pause,70))
test-rxmac_fc_pfc: $(RXMAC_BIN)
	$(call run_test,rxmac_fc_pfc,$(call rxmac_run,rxmac_fc_pfc,71))
test-rxmac_lencheck: $(RXMAC_BIN)
	$(call run_test,rxmac_lencheck,$(call rxmac_run,rxmac_lencheck,72))

# MAC merge (mPacket) tests of the RX MAC: their own build (tb_rxmac_mpkt connects the
# merge ports of the architecture specification's RX MAC section).
RXMAC_MPKT_TESTS := rxmac_mpkt_good rxmac_mpkt_errors rxmac_mpkt_verify
# reassembly time-out and quiesce close
RXMAC_MPKT_TESTS += rxmac_mpkt_reasm
# frame records of preemptable frames cut at the maximum
RXMAC_MPKT_TESTS += rxmac_mpkt_cutlen
TEST_NAMES       += $(RXMAC_MPKT_TESTS)
RXMAC_MPKT_BIN   := $(BUILD)/rxmac_mpkt/tb_rxmac_mpkt
RXMAC_MPKT_FLAGS := +incdir+rtl/include +incdir+rtl/include/cfg_gateway +incdir+dv/tests/rxmac \
                    +incdir+dv/model -f rtl/common/common.f -f rtl/rxmac/rxmac.f \
                    $(sort $(wildcard dv/assert/common/*.sv dv/assert/rxmac/*.sv)) \
                    dv/tests/rxmac/rxmac_test_mpkt_if.sv dv/tests/rxmac/rxmac_test_mpkt_pkg.sv \
                    dv/tests/rxmac/rxmac_test_mpkt_tb.sv dv/dpi/vg_zlib_dpi.c -LDFLAGS -lz \
                    --top-module tb_rxmac_mpkt --timescale 1ns/1ps

$(RXMAC_MPKT_BIN): $(RXMAC_SRCS) dv/model/vg_mpacket.sv dv/model/vg_mm_model.sv
	@mkdir -p $(BUILD)/rxmac_mpkt $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(RXMAC_MPKT_FLAGS) --Mdir $(BUILD)/rxmac_mpkt -o tb_rxmac_mpkt \
	  > $(BUILD)/logs/rxmac_mpkt_build.log 2>&1 || \
	  (tail -n 30 $(BUILD)/logs/rxmac_mpkt_build.log; exit 1)

rxmac_mpkt_run = $(RXMAC_MPKT_BIN) $(VL_RUN_FLAGS) +verilator+seed+$(2) +TEST=$(1)

.PHONY: $(addprefix test-,$(RXMAC_MPKT_TESTS))
test-rxmac_mpkt_good: $(RXMAC_MPKT_BIN)
	$(call run_test,rxmac_mpkt_good,$(call rxmac_mpkt_run,rxmac_mpkt_good,67))
test-rxmac_mpkt_errors: $(RXMAC_MPKT_BIN)
	$(call run_test,rxmac_mpkt_errors,$(call rxmac_mpkt_run,rxmac_mpkt_errors,68))
test-rxmac_mpkt_verify: $(RXMAC_MPKT_BIN)
	$(call run_test,rxmac_mpkt_verify,$(call rxmac_mpkt_run,rxmac_mpkt_verify,69))
test-rxmac_mpkt_reasm: $(RXMAC_MPKT_BIN)
	$(call run_test,rxmac_mpkt_reasm,$(call rxmac_mpkt_run,rxmac_mpkt_reasm,70))
test-rxmac_mpkt_cutlen: $(RXMAC_MPKT_BIN)
	$(call run_test,rxmac_mpkt_cutlen,$(call rxmac_mpkt_run,rxmac_mpkt_cutlen,74))
