[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 32

[engines]
smtbmc yices

[script]
read_slang -I . --empty-blackboxes --top sm_cmd_ring_prop sm_cmd_tables_cut.v sm_cmd_ring.v sm_cmd.v sm_cmd_ring_prop.sv
prep -top sm_cmd_ring_prop
flatten
delete t:*sm_cmd_tables*
setundef -undriven -anyseq

[files]
../../../rtl/sm_defs.vh
sm_cmd_tables_cut.v
../../../rtl/cmd/sm_cmd_ring.v
../../../rtl/cmd/sm_cmd.v
sm_cmd_ring_prop.sv
