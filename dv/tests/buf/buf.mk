# Shared packet buffer unit tests (class-based). One build per buffer shape, shared by the
# tests of that shape: gw_tx (gateway 64 KB, 256-byte cells, 8 queues; TX shape: one write
# context, cut-through, two read engines), gw_rx (gateway geometry, RX shape: two write
# contexts, one engine), sp_tx and sp_rx (sensor-port 4 KB, 64-byte cells, 2 queues).
# Expected words, cell counts and queue states come from the model in dv/tests/buf, written
# from the specification, never from the RTL.
BUF_SHAPES  := gw_tx gw_rx sp_tx sp_rx
BUF_KINDS   := random full quota reset
BUF_TESTS   := $(foreach s,$(BUF_SHAPES),$(foreach k,$(BUF_KINDS),buf_$(s)_$(k))) \
               buf_gw_rx_abort buf_sp_rx_abort buf_gw_tx_pace buf_sp_tx_pace \
               buf_gw_tx_stream buf_sp_tx_stream
TEST_NAMES  += $(BUF_TESTS)
BUF_SRCS    := $(wildcard rtl/buf/*.v rtl/common/generic/*.v $(RTL_INC_DEPS) dv/assert/common/*.sv \
               dv/assert/buf/*.sv dv/tests/buf/*)

# parameters per shape: NUM_QUEUES BUF_BYTES CELL_BYTES NUM_RD NUM_WR CT_EN
BUF_P_gw_tx := 8 65536 256 2 1 1
BUF_P_gw_rx := 8 65536 256 1 2 0
BUF_P_sp_tx := 2 4096 64 2 1 1
BUF_P_sp_rx := 2 4096 64 1 2 0
buf_gflags   = -GNUM_QUEUES=$(word 1,$(1)) -GBUF_BYTES=$(word 2,$(1)) \
               -GCELL_BYTES=$(word 3,$(1)) -GNUM_RD=$(word 4,$(1)) -GNUM_WR=$(word 5,$(1)) \
               -GCT_EN=$(word 6,$(1))

BUF_FLAGS := +incdir+rtl/include +incdir+rtl/include/cfg_gateway +incdir+dv/tests/buf \
             -f rtl/common/common.f -f rtl/buf/buf.f \
             $(sort $(wildcard dv/assert/common/*.sv dv/assert/buf/*.sv)) \
             dv/tests/buf/buf_if.sv dv/tests/buf/buf_pkg.sv dv/tests/buf/tb_buf.sv \
             --top-module tb_buf --timescale 1ns/1ps

define buf_build_rule
$(BUILD)/buf_$(1)/tb_buf: $(BUF_SRCS)
	@mkdir -p $(BUILD)/buf_$(1) $(BUILD)/logs
	@echo "verilator build: $$@"
	@$(VERILATOR) $(VL_SIM_FLAGS) $(BUF_FLAGS) $(call buf_gflags,$(BUF_P_$(1))) \
	  --Mdir $(BUILD)/buf_$(1) -o tb_buf > $(BUILD)/logs/buf_$(1)_build.log 2>&1 || \
	  (tail -n 30 $(BUILD)/logs/buf_$(1)_build.log; exit 1)
endef
$(foreach s,$(BUF_SHAPES),$(eval $(call buf_build_rule,$(s))))

# buf_run(shape, kind, seed)
buf_run = $(BUILD)/buf_$(1)/tb_buf $(VL_RUN_FLAGS) +verilator+seed+$(3) +TEST=$(2) \
          +NAME=buf_$(1)_$(2)

# shape | kind | seed
BUF_RUNS := \
  gw_tx:random:301 \
  gw_tx:full:302 \
  gw_tx:quota:303 \
  gw_tx:reset:304 \
  gw_rx:random:305 \
  gw_rx:full:306 \
  gw_rx:quota:307 \
  gw_rx:reset:308 \
  sp_tx:random:309 \
  sp_tx:full:310 \
  sp_tx:quota:311 \
  sp_tx:reset:312 \
  sp_rx:random:313 \
  sp_rx:full:314 \
  sp_rx:quota:315 \
  sp_rx:reset:316 \
  gw_rx:abort:318 \
  sp_rx:abort:319 \
  gw_tx:pace:320 \
  sp_tx:pace:321 \
  gw_tx:stream:322 \
  sp_tx:stream:323

buf_field = $(word $(2),$(subst :, ,$(1)))
define buf_test_rule
.PHONY: test-buf_$(call buf_field,$(1),1)_$(call buf_field,$(1),2)
test-buf_$(call buf_field,$(1),1)_$(call buf_field,$(1),2): $(BUILD)/buf_$(call buf_field,$(1),1)/tb_buf
	$$(call run_test,buf_$(call buf_field,$(1),1)_$(call buf_field,$(1),2),$$(call \
	  buf_run,$(call buf_field,$(1),1),$(call buf_field,$(1),2),$(call buf_field,$(1),3)))
endef
$(foreach t,$(BUF_RUNS),$(eval $(call buf_test_rule,$(t))))

# The free-cell list proof harness in Verilator: its properties as concurrent assertions
# under random requests (the same properties are proven by `make formal`).
TEST_NAMES += buf_link_prf
$(BUILD)/buf_link_prf/tb_vg_buf_link_prf: rtl/buf/vg_buf_link.v dv/formal/vg_buf_link_prf.sv \
    dv/tests/buf/tb_vg_buf_link_prf.sv dv/assert/buf/vg_buf_link_chk.sv
	@mkdir -p $(BUILD)/buf_link_prf $(BUILD)/logs
	@echo "verilator build: $@"
	@$(VERILATOR) $(VL_SIM_FLAGS) rtl/buf/vg_buf_link.v dv/assert/buf/vg_buf_link_chk.sv \
	  dv/formal/vg_buf_link_prf.sv dv/tests/buf/tb_vg_buf_link_prf.sv \
	  --top-module tb_vg_buf_link_prf --timescale 1ns/1ps --Mdir $(BUILD)/buf_link_prf \
	  -o tb_vg_buf_link_prf > $(BUILD)/logs/buf_link_prf_build.log 2>&1 || \
	  (tail -n 30 $(BUILD)/logs/buf_link_prf_build.log; exit 1)
.PHONY: test-buf_link_prf
test-buf_link_prf: $(BUILD)/buf_link_prf/tb_vg_buf_link_prf
	$(call run_test,buf_link_prf,$(BUILD)/buf_link_prf/tb_vg_buf_link_prf $(VL_RUN_FLAGS) \
	  +verilator+seed+317)

# The free-cell list proof joins `make formal` (dv/formal/buf_link.sby).
.PHONY: formal-buf-link
formal: formal-buf-link
formal-buf-link:
	@mkdir -p $(BUILD)/formal
	@if sby -f -d $(BUILD)/formal/buf_link_c16 dv/formal/buf_link.sby buf_link_c16 \
	  > $(BUILD)/formal/buf_link_c16.log 2>&1; then echo "PASS formal buf_link_c16"; \
	else echo "FAIL formal buf_link_c16"; \
	  grep -E 'failed assertion|ERROR' $(BUILD)/formal/buf_link_c16.log | head -n 3; exit 1; fi
