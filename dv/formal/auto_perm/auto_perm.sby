[tasks]
prove
cover
galois pdr
galois_n8 pdr

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
pdr: mode prove

[engines]
prove: smtbmc yices
cover: smtbmc yices
pdr: abc pdr

[script]
# At LOGN_MAX = 5 the row function of the shared definitions selects
# word[1:2], which slang rejects unless told otherwise. sm_auto never calls it.
prove: read_slang -I . -Wno-range-select-reversed --top sm_auto_perm_prop -G LOGN_MAX=5 sm_fifo.v sm_ram_sp.v sm_auto.v sm_auto_perm_prop.sv
cover: read_slang -I . -Wno-range-select-reversed --top sm_auto_perm_prop -G LOGN_MAX=5 -G HELPERS=0 -G COVERS=1 sm_fifo.v sm_ram_sp.v sm_auto.v sm_auto_perm_prop.sv
galois: read_slang -I . -Wno-range-select-reversed --top sm_auto_galois_prop -G LOGN_MAX=5 sm_auto_galois.v sm_auto_galois_prop.sv
galois_n8: read_slang -I . --top sm_auto_galois_prop -G LOGN_MAX=8 sm_auto_galois.v sm_auto_galois_prop.sv
prove: prep -top sm_auto_perm_prop
cover: prep -top sm_auto_perm_prop
pdr: prep -top sm_auto_galois_prop
setundef -undriven -anyseq
pdr: flatten
pdr: opt -full
pdr: techmap
pdr: opt -fast
pdr: setundef -anyseq

[files]
../../../rtl/sm_defs.vh
../../../rtl/common/sm_fifo.v
../../../rtl/common/sm_ram_sp.v
../../../rtl/auto/sm_auto.v
../../../rtl/auto/sm_auto_galois.v
sm_auto_perm_prop.sv
sm_auto_galois_prop.sv
