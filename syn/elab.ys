# Elaboration check of the whole design (configuration @CFG@). Fails on a latch outside the
# clock-gate cell, a combinational loop, an undriven or a multiply driven net, or a net
# driven by both a signal and a constant (the front end resolves that with only a warning,
# which the logger turns into an error), or a synchronizer whose first stage takes the output
# of a gate (below).
logger -werror "[Cc]onflict"
read_slang -f rtl/@CFG@.f --top @TOP@
hierarchy -check -top @TOP@
proc
opt_clean
check -assert
select -assert-none */t:$dlatch */t:$adlatch */t:$dlatchsr */t:$sr %u %u %u */a:src=*/vg_clk_gate.v:* %d
flatten
opt_clean
check -assert
# Synchronizer inputs: the first stage of every vg_sync_bit (the capture flops of every
# crossing: vg_sync_bus, vg_sync_pulse, vg_gray_sync and vg_fifo_async are built on it) takes
# only flop outputs, top-level input ports or constants, never a gate, which can glitch
# between two source edges. The flops' data inputs are split into single-bit nets and every
# cell driving one of them must be a flop (stages after the first are driven by the
# synchronizer's own flops). The test-mode input is held at 0, as in functional timing, so
# that vg_rst_sync's bypass multiplexer folds to the flop behind it.
connect -set dft_test_en_i 1'b0
opt_expr
opt_clean
splitnets -ports
select -set vg_sync a:src=*/vg_sync_bit.v:* t:$aldff t:$adff %u t:$dff %u %i
select -assert-min 1 @vg_sync
select -set vg_sync_d @vg_sync %ci1:+[D] @vg_sync %d
select -set vg_sync_drv @vg_sync_d %ci1 @vg_sync_d %d
select -set vg_ff t:$aldff t:$adff %u t:$dff %u t:$dffe %u t:$adffe %u t:$aldffe %u t:$dffsr %u t:$dffsre %u
select -set vg_sync_bad @vg_sync_drv @vg_ff %d
# on a failure the log holds each offending cell with its source line; the message names the
# cells and the nets they drive
dump @vg_sync_bad
select -assert-none @vg_sync_bad %co1
