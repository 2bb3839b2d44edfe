[tasks]
sb
sb_cover
slot_mul bmc_tasks
limb_mul bmc_tasks
slot_free bmc_tasks
limb_free bmc_tasks

[options]
sb: mode prove
sb: depth 1
sb_cover: mode cover
sb_cover: depth 16
bmc_tasks: mode bmc
bmc_tasks: depth 40

[engines]
sb: smtbmc boolector
sb_cover: smtbmc yices
bmc_tasks: abc bmc3

[script]
sb: read_slang --top sm_seq_sb_prop sm_seq_sb.v sm_seq_ready.v sm_seq_sb_prop.sv
sb_cover: read_slang --top sm_seq_sb_prop sm_seq_sb.v sm_seq_ready.v sm_seq_sb_prop.sv
sb: prep -top sm_seq_sb_prop
sb_cover: prep -top sm_seq_sb_prop
bmc_tasks: read_slang -I . --top sm_seq_order_prop sm_fifo.v sm_seq_queue.v sm_seq_sb.v sm_seq_ready.v sm_seq_rom.v sm_seq_decode.v sm_seq_expand.v sm_seq_xfer.v sm_seq_retire.v sm_seq_issue.v sm_seq.v sm_seq_order_prop.sv \
slot_mul: -G WATCH_SLOTS=1 -G OPCODE=1 -G SET_CFG=32'h8001110C -G ERRORS=0
limb_mul: -G WATCH_SLOTS=0 -G OPCODE=1 -G SET_CFG=32'h8001110C -G ERRORS=0
slot_free: -G WATCH_SLOTS=1
limb_free: -G WATCH_SLOTS=0
bmc_tasks: prep -top sm_seq_order_prop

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
sm_seq_sb_prop.sv
