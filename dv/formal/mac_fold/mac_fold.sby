[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang -I . --top sm_mac_fold_prop sm_modred.v sm_mac_red.v sm_mac_acc.v sm_mac_fold_prop.sv
prep -top sm_mac_fold_prop

[files]
../../../rtl/common/sm_modred.v
../../../rtl/mac/sm_mac_red.v
../../../rtl/mac/sm_mac_acc.v
sm_mac_fold_prop.sv
