# SymbiYosys proof of vg_sync_pulse with two free clocks (multiclock). Each property is
# also a concurrent assertion in dv/assert/common/vg_sync_pulse_chk.sv, run in Verilator.
# Run from the repository root: sby -f -d build/formal/sync_pulse dv/formal/sync_pulse.sby
# A proof not decided within the timeout (seconds) ends as TIMEOUT and fails make formal,
# as an undecided induction (UNKNOWN) does.
[options]
mode prove
depth 40
timeout 600
multiclock on

[engines]
smtbmc yices

[script]
read_slang vg_sync_bit.v vg_sync_pulse.v vg_sync_pulse_prf.sv --top vg_sync_pulse_prf
prep -top vg_sync_pulse_prf

[files]
rtl/common/generic/vg_sync_bit.v
rtl/common/generic/vg_sync_pulse.v
dv/formal/vg_sync_pulse_prf.sv
