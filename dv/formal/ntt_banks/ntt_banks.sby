[tasks]
b4_n5 pdr
b4_n5_cover cover
b4_n8 induct engine
b8_n7 induct engine
b16_n8 induct engine

[options]
pdr: mode prove
induct: mode prove
induct: depth 24
cover: mode cover
cover: depth 224

[engines]
pdr: abc pdr
induct: smtbmc yices
cover: smtbmc yices

[script]
# At LOGN_MAX = 5 the row function selects word[1:2], which slang rejects
# unless told otherwise. The proof does not use the row.
b4_n5: read_slang -I . -Wno-range-select-reversed --top sm_ntt_banks_prop -G BUTTERFLIES=4 -G LOGN_MAX=5 -G LOGN_LOW=5 -G HELPERS=0 sm_modmul.v sm_modred.v sm_ram_sp.v sm_spad_arb.v sm_spad_group.v sm_spad.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed_decode.v sm_ntt_seed_file.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b4_n5_cover: read_slang -I . -Wno-range-select-reversed --top sm_ntt_banks_prop -G BUTTERFLIES=4 -G LOGN_MAX=5 -G LOGN_LOW=5 -G HELPERS=0 -G COVERS=1 sm_modmul.v sm_modred.v sm_ram_sp.v sm_spad_arb.v sm_spad_group.v sm_spad.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed_decode.v sm_ntt_seed_file.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b4_n8: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=4 -G LOGN_MAX=8 -G LOGN_LOW=5 sm_modmul.v sm_modred.v sm_ram_sp.v sm_spad_arb.v sm_spad_group.v sm_spad.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed_decode.v sm_ntt_seed_file.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b8_n7: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=8 -G LOGN_MAX=7 -G LOGN_LOW=5 sm_modmul.v sm_modred.v sm_ram_sp.v sm_spad_arb.v sm_spad_group.v sm_spad.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed_decode.v sm_ntt_seed_file.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b16_n8: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=16 -G LOGN_MAX=8 -G LOGN_LOW=5 sm_modmul.v sm_modred.v sm_ram_sp.v sm_spad_arb.v sm_spad_group.v sm_spad.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed_decode.v sm_ntt_seed_file.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
prep -top sm_ntt_banks_prop
setundef -undriven -anyseq
pdr: flatten
pdr: opt -full
pdr: techmap
pdr: opt -fast
pdr: setundef -anyseq

[files]
../../../rtl/sm_defs.vh
../../../rtl/common/sm_modmul.v
../../../rtl/common/sm_modred.v
../../../rtl/common/sm_ram_sp.v
../../../rtl/spad/sm_spad_arb.v
../../../rtl/spad/sm_spad_group.v
../../../rtl/spad/sm_spad.v
../../../rtl/ntt/sm_ntt_geom.v
../../../rtl/ntt/sm_ntt_addr.v
../../../rtl/ntt/sm_ntt_butterfly.v
../../../rtl/ntt/sm_ntt_twiddle.v
../../../rtl/ntt/sm_ntt_datapath.v
../../../rtl/ntt/sm_ntt_seed_decode.v
../../../rtl/ntt/sm_ntt_seed_file.v
../../../rtl/ntt/sm_ntt_seed.v
../../../rtl/ntt/sm_ntt.v
ntt/sm_ntt_seed.vh ../../../rtl/ntt/sm_ntt_seed.vh
sm_ntt_banks_prop.sv
