# SymbiYosys proofs of small common control blocks (k-induction). Each property is also a
# concurrent assertion in the bound checkers under dv/assert/common, run in Verilator.
# Run from the repository root: sby -f -d build/formal/<task> dv/formal/formal.sby <task>
# A proof not decided within the timeout (seconds) ends as TIMEOUT and fails make formal,
# as an undecided induction (UNKNOWN) does.
[tasks]
arb_rr_n5
arb_rr_n2
fifo_sync_d5
fifo_sync_d4

[options]
mode prove
depth 24
timeout 600

[engines]
smtbmc yices

[script]
arb_rr_n5: read_slang vg_arb_rr.v vg_arb_rr_prf.sv --top vg_arb_rr_prf -G N=5
arb_rr_n2: read_slang vg_arb_rr.v vg_arb_rr_prf.sv --top vg_arb_rr_prf -G N=2
fifo_sync_d5: read_slang vg_fifo_sync.v vg_fifo_sync_prf.sv --top vg_fifo_sync_prf -G DEPTH=5
fifo_sync_d4: read_slang vg_fifo_sync.v vg_fifo_sync_prf.sv --top vg_fifo_sync_prf -G DEPTH=4
arb_rr_n5: prep -top vg_arb_rr_prf
arb_rr_n2: prep -top vg_arb_rr_prf
fifo_sync_d5: prep -top vg_fifo_sync_prf
fifo_sync_d4: prep -top vg_fifo_sync_prf
async2sync

[files]
rtl/common/generic/vg_arb_rr.v
rtl/common/generic/vg_fifo_sync.v
dv/formal/vg_arb_rr_prf.sv
dv/formal/vg_fifo_sync_prf.sv
