[tasks]
b4_n5 pdr verilog
b4_n6 induct
b4_n8 induct
b8_n7 induct
b16_n8 induct
b4_n6_passes bounded
b4_n5_passes bounded verilog

[options]
pdr: mode prove
induct: mode prove
induct: depth 24
bounded: mode bmc
b4_n6_passes: depth 120
b4_n5_passes: depth 100

[engines]
pdr: abc pdr
induct: smtbmc yices
bounded: abc bmc3

[script]
b4_n5: read_verilog -defer -I. sm_modmul.v sm_modred.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed.v sm_ntt.v
b4_n5: read_verilog -defer -I. -sv -formal sm_ntt_banks_prop.sv
b4_n5: chparam -set BUTTERFLIES 4 -set LOGN_MAX 5 -set LOGN_LOW 5 -set CHECK_PASSES 0 -set HELPERS 0 sm_ntt_banks_prop
b4_n6: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=4 -G LOGN_MAX=6 -G LOGN_LOW=6 -G CHECK_PASSES=0 sm_modmul.v sm_modred.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b4_n8: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=4 -G LOGN_MAX=8 -G LOGN_LOW=6 -G CHECK_PASSES=0 sm_modmul.v sm_modred.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b8_n7: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=8 -G LOGN_MAX=7 -G LOGN_LOW=7 -G CHECK_PASSES=0 sm_modmul.v sm_modred.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b16_n8: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=16 -G LOGN_MAX=8 -G LOGN_LOW=8 -G CHECK_PASSES=0 sm_modmul.v sm_modred.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b4_n6_passes: read_slang -I . --top sm_ntt_banks_prop -G BUTTERFLIES=4 -G LOGN_MAX=6 -G LOGN_LOW=6 sm_modmul.v sm_modred.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed.v sm_ntt.v sm_ntt_banks_prop.sv
b4_n5_passes: read_verilog -defer -I. sm_modmul.v sm_modred.v sm_ntt_geom.v sm_ntt_addr.v sm_ntt_butterfly.v sm_ntt_twiddle.v sm_ntt_datapath.v sm_ntt_seed.v sm_ntt.v
b4_n5_passes: read_verilog -defer -I. -sv -formal sm_ntt_banks_prop.sv
b4_n5_passes: chparam -set BUTTERFLIES 4 -set LOGN_MAX 5 -set LOGN_LOW 5 -set HELPERS 0 sm_ntt_banks_prop
prep -top sm_ntt_banks_prop
pdr: flatten
bounded: flatten
pdr: opt -full
bounded: opt -full
pdr: techmap
bounded: techmap
pdr: opt -fast
bounded: opt -fast
pdr: setundef -anyseq
bounded: setundef -anyseq
setundef -undriven -anyseq

[files]
../../../rtl/sm_defs.vh
../../../rtl/common/sm_modmul.v
../../../rtl/common/sm_modred.v
../../../rtl/ntt/sm_ntt_geom.v
../../../rtl/ntt/sm_ntt_addr.v
../../../rtl/ntt/sm_ntt_butterfly.v
../../../rtl/ntt/sm_ntt_twiddle.v
../../../rtl/ntt/sm_ntt_datapath.v
../../../rtl/ntt/sm_ntt_seed.v
../../../rtl/ntt/sm_ntt.v
sm_ntt_banks_prop.sv
