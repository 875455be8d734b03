# SymbiYosys proof of the free-cell list of the shared packet buffer (vg_buf_link) by
# k-induction in its smallest legal size (16 cells); the bitwuzla solver closes the
# induction step in a few minutes (4.5 measured under load) where yices did not finish in 10. The same properties run
# as concurrent assertions in Verilator with 64 cells (test buf_link_prf).
# Run from the repository root: sby -f -d build/formal/<task> dv/formal/buf_link.sby <task>
# A proof not decided within the timeout (seconds) ends as TIMEOUT and fails make formal,
# as an undecided induction (UNKNOWN) does.
[tasks]
buf_link_c16

[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL vg_buf_link.v vg_buf_link_prf.sv --top vg_buf_link_prf -G NCELLS=16 -G CW=4
prep -top vg_buf_link_prf
async2sync

[files]
rtl/buf/vg_buf_link.v
dv/formal/vg_buf_link_prf.sv
