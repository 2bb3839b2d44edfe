[tasks]
prove
progress
resume cover
fatal cover
wrap cover
fetch_err cover

[options]
prove: mode prove
prove: depth 4
progress: mode prove
progress: depth 4
cover: mode cover
resume: depth 44
fatal: depth 40
wrap: depth 44
fetch_err: depth 32

[engines]
smtbmc yices

[script]
read_slang -I . --empty-blackboxes --top sm_cmd_ring_prop sm_cmd_tables_cut.v sm_cmd_ring.v sm_cmd.v sm_cmd_ring_model_chk.sv sm_cmd_ring_prop.sv \
prove: -G COVER_GOAL=0
progress: -G COVER_GOAL=0 -G RESPONSE_BOUNDS=1
resume: -G COVER_GOAL=1 -G RING_LOG2_MAX=2
fatal: -G COVER_GOAL=2 -G RING_LOG2_MAX=2
wrap: -G COVER_GOAL=3 -G RING_LOG2_MAX=2
fetch_err: -G COVER_GOAL=4 -G RING_LOG2_MAX=2
prep -top sm_cmd_ring_prop
flatten
delete t:*sm_cmd_tables*
setundef -undriven -anyseq

[files]
../../../rtl/sm_defs.vh
sm_cmd_tables_cut.v
../../../rtl/cmd/sm_cmd_ring.v
../../../rtl/cmd/sm_cmd.v
cmd/sm_cmd_ring_regs.vh ../../../rtl/cmd/sm_cmd_ring_regs.vh
../../../rtl/cmd/sm_cmd_ring_model_chk.sv
sm_cmd_ring_prop.sv
