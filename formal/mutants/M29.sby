# One-step relational induction of M29, see M29_miter.py

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_rtlil everted.il
read_slang --top m29_miter miter.sv
hierarchy -top m29_miter
flatten
opt -full

[files]
../../build/mutants_equiv/M29/everted.il
../../build/mutants_equiv/M29/miter.sv
