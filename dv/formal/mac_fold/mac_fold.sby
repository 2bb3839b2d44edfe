[tasks]
prove fold
cover fold
sched

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12
sched: mode prove

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
sched: abc pdr

[script]
fold: read_slang -I . --top sm_mac_fold_prop sm_modred.v sm_mac_red.v sm_mac_acc.v sm_mac_fold_prop.sv
fold: prep -top sm_mac_fold_prop
sched: read_slang -I . --top sm_mac_sched_prop sm_modred.v sm_mac_red.v sm_mac_acc.v sm_mac_lane.v sm_mac_lanes.v sm_mac_out.v sm_mac_core.v sm_mac_sched_prop.sv
sched: prep -top sm_mac_sched_prop
sched: flatten
sched: opt_clean
sched: opt -full
sched: techmap
sched: opt -fast
sched: setundef -anyseq

[files]
../../../rtl/sm_defs.vh
../../../rtl/common/sm_modred.v
../../../rtl/mac/sm_mac_red.v
../../../rtl/mac/sm_mac_acc.v
../../../rtl/mac/sm_mac_lane.v
../../../rtl/mac/sm_mac_lanes.v
../../../rtl/mac/sm_mac_out.v
../../../rtl/mac/sm_mac_core.v
sm_mac_fold_prop.sv
sm_mac_sched_prop.sv
