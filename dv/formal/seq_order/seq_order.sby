[tasks]
sb
sb_cover
slot bmc_tasks
limb bmc_tasks
rot_slot bmc_tasks rot
rot_limb bmc_tasks rot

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
slot: -G WATCH_SLOTS=1
limb: -G WATCH_SLOTS=0
rot_slot: -G WATCH_SLOTS=1 -G ROTATION=1 sm_auto_galois.v
rot_limb: -G WATCH_SLOTS=0 -G ROTATION=1 sm_auto_galois.v
bmc_tasks: prep -top sm_seq_order_prop
# Cut points: the slot task takes the workspace ready tests as free inputs and
# the limb task the slot counts, because neither property reads them and a
# free value only adds behaviour.
slot: select -assert-count 2 w:u_dut.u_issue.ready_one_ok w:u_dut.u_issue.ready_range_ok
slot: cutpoint w:u_dut.u_issue.ready_one_ok w:u_dut.u_issue.ready_range_ok
limb: select -assert-count 4 w:u_dut.u_issue.wr_app w:u_dut.u_issue.rd_app w:u_dut.u_issue.wr_cmp w:u_dut.u_issue.rd_cmp
limb: cutpoint w:u_dut.u_issue.wr_app w:u_dut.u_issue.rd_app w:u_dut.u_issue.wr_cmp w:u_dut.u_issue.rd_cmp
rot_slot: select -assert-count 2 w:u_dut.u_issue.ready_one_ok w:u_dut.u_issue.ready_range_ok
rot_slot: cutpoint w:u_dut.u_issue.ready_one_ok w:u_dut.u_issue.ready_range_ok
rot_limb: select -assert-count 4 w:u_dut.u_issue.wr_app w:u_dut.u_issue.rd_app w:u_dut.u_issue.wr_cmp w:u_dut.u_issue.rd_cmp
rot_limb: cutpoint w:u_dut.u_issue.wr_app w:u_dut.u_issue.rd_app w:u_dut.u_issue.wr_cmp w:u_dut.u_issue.rd_cmp
# The rotation tasks take done of sm_auto_galois as a free value, so that the
# program starts within the depth whatever the unit's latency. h reaches no
# property and drops out of the model.
rot: select -assert-count 1 w:u_dut.galois_done
rot: cutpoint w:u_dut.galois_done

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
rot: ../../../rtl/auto/sm_auto_galois.v
sm_seq_order_prop.sv
sm_seq_sb_prop.sv
