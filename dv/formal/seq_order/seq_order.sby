[tasks]
slot_mul
limb_mul
slot_free
limb_free

[options]
mode bmc
slot_mul: depth 40
limb_mul: depth 40
slot_free: depth 40
limb_free: depth 40

[engines]
abc bmc3

[script]
read_slang -I . --top sm_seq_order_prop sm_fifo.v sm_seq_queue.v sm_seq_sb.v sm_seq_ready.v sm_seq_rom.v sm_seq_decode.v sm_seq_expand.v sm_seq_xfer.v sm_seq_retire.v sm_seq_issue.v sm_seq.v sm_seq_order_prop.sv \
slot_mul: -G WATCH_SLOTS=1 -G OPCODE=1 -G SET_CFG=32'h8001110C -G ERRORS=0
limb_mul: -G WATCH_SLOTS=0 -G OPCODE=1 -G SET_CFG=32'h8001110C -G ERRORS=0
slot_free: -G WATCH_SLOTS=1
limb_free: -G WATCH_SLOTS=0
prep -top sm_seq_order_prop

[files]
../../../rtl/sm_defs.vh
seq/sm_seq_uop.vh ../../../rtl/seq/sm_seq_uop.vh
../../../rtl/common/sm_fifo.v
../../../rtl/seq/sm_seq_queue.v
../../../rtl/seq/sm_seq_sb.v
../../../rtl/seq/sm_seq_ready.v
../../../rtl/seq/sm_seq_rom.v
../../../rtl/seq/sm_seq_decode.v
../../../rtl/seq/sm_seq_expand.v
../../../rtl/seq/sm_seq_xfer.v
../../../rtl/seq/sm_seq_retire.v
../../../rtl/seq/sm_seq_issue.v
../../../rtl/seq/sm_seq.v
sm_seq_order_prop.sv
