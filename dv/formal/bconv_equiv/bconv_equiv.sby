[tasks]
m32

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . --top sm_bconv_ctl_equiv sm_bconv_ctl.v sm_bconv_ctl_mutant.v sm_bconv_ctl_equiv.sv
hierarchy -top sm_bconv_ctl_equiv
proc
flatten
memory_collect
memory_map
# memory_map leaves a read past the 20 words of out_entry_reg undriven, and
# sby would make it a free value in each copy, so both copies read zero there
setundef -undriven -zero
prep -top sm_bconv_ctl_equiv

[files]
../../../rtl/sm_defs.vh
../../../rtl/bconv/sm_bconv_ctl.v
../../../dv/formal/bconv_equiv/sm_bconv_ctl_equiv.sv
# written by test_formal.py from the table row
sm_bconv_ctl_mutant.v
