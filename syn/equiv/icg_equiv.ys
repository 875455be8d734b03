# Equivalence of one unit synthesized with and without register-bank clock gating (make
# equiv-icg). Both designs are the unit after coarse synthesis, before cell mapping:
# ungated.il and gated.il of `make synth-unit-<unit> SYN_ICG_DUMP=1` (syn/synth.tcl).
# A gated flip-flop (clocked by its bank's clock gate, no enable) cannot be paired with an
# enabled one by an equivalence check that ignores clocks (eqy's, and Yosys's equiv passes
# on the netlists as they are). So both designs are first turned into multi-clock models
# on one global step (clk2fflogic: every clock, reset and data input free at every step,
# each flip-flop and the clock gate's latch sampled on the edges of its own clock), and
# the equivalence passes pair every output and every flip-flop by name and prove each pair
# over three steps of the global model (equiv_simple -seq 3, equiv_induct -seq 3). The RAM
# and register-file macros have no model here: equiv_make merges the two designs' copies
# of each into one cell, whose read data equiv_induct then takes as a free input shared by
# both sides (-ignore-unknown-cells), which cannot prove a pair that differs.
# @TOP@: the unit's top module; @DIR@: the folder of its synthesis run; @MODEL@: the ICG
# cell model (the simulation model of the platform cell); @TEST@: the value the gated
# unit's two test inputs are held at (0: mission mode, which must prove; 1: the test-mode
# override, which must not).
read_rtlil @DIR@/ungated.il
rename @TOP@ gold
design -stash gold
read_rtlil @DIR@/gated.il
rename @TOP@ gate
design -copy-from gold -as gold gold
read_verilog -overwrite @MODEL@
proc
flatten gate
# The test inputs the gated unit gained are held at @TEST@; the ungated unit gets them as
# unused inputs, so that both have the same ports.
delete -port gate/dft_test_en_i gate/scan_en_i
cd gate
connect -set dft_test_en_i 1'b@TEST@
connect -set scan_en_i 1'b@TEST@
cd ..
add -input dft_test_en_i 1 gold
add -input scan_en_i 1 gold
clk2fflogic gold gate
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 3
equiv_induct -seq 3 -ignore-unknown-cells
equiv_status
