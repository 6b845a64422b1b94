[options]
mode bmc
vcd_sim on
depth 13
skip 12

[engines]
smtbmc --nopresat bitwuzla

[script]
read_slang -I. -D BW_PROOF -G OP_KIND=6 -G BOUND=12 -G KEY_BITS=3 -G QTY_BITS=3 -G TICK_LOW=7 -G OP_SLOTS=1 -G CHECKS=126 --single-unit bw_formal_ost_defs.vh bw_crc32_step.v bw_ram_sp.v bw_fifo.v bw_op_fifo.v bw_oid_hash.v bw_oid_stash.v bw_oid_chain.v bw_oid.v bw_lvl_hash.v bw_lvl_pick.v bw_lvl.v bw_bmp_walker.v bw_bmp.v bw_agg.v bw_ost_free.v bw_ost_msg.v bw_ost_store.v bw_ost_queue.v bw_ost_add.v bw_ost_remove.v bw_ost_front.v bw_ost_ahead.v bw_ost_cache.v bw_ost_writes.v bw_ost_out.v bw_ost_ver.v bw_ost_modify.v bw_ost_seq.v bw_ost_commit.v bw_ost_decide.v bw_ost_apply.v bw_ost_ctrl.v bw_ost.v bw_eng_arb.v bw_eng.v bw_formal_ost_book.sv bw_formal_ost.sv --top bw_formal_ost
prep -top bw_formal_ost
# The front end adds latches beside the level table's s1_bucket0_reg and stash index; keep the registers
delete t:$dlatch
memory_map
opt -fast
flatten
setundef -undriven -anyseq

[files]
bw_formal_ost_defs.vh
../../rtl/bw_defs.vh
../../rtl/common/bw_crc32_step.v
../../rtl/common/bw_ram_sp.v
../../rtl/common/bw_fifo.v
../../rtl/common/bw_op_fifo.v
../../rtl/oid/bw_oid_hash.v
../../rtl/oid/bw_oid_stash.v
../../rtl/oid/bw_oid_chain.v
../../rtl/oid/bw_oid.v
../../rtl/lvl/bw_lvl_hash.v
../../rtl/lvl/bw_lvl_pick.v
../../rtl/lvl/bw_lvl.v
../../rtl/bmp/bw_bmp_walker.v
../../rtl/bmp/bw_bmp.v
../../rtl/agg/bw_agg.v
../../rtl/eng/bw_ost_free.v
../../rtl/eng/bw_ost_msg.v
../../rtl/eng/bw_ost_store.v
../../rtl/eng/bw_ost_queue.v
../../rtl/eng/bw_ost_add.v
../../rtl/eng/bw_ost_remove.v
../../rtl/eng/bw_ost_front.v
../../rtl/eng/bw_ost_ahead.v
../../rtl/eng/bw_ost_cache.v
../../rtl/eng/bw_ost_writes.v
../../rtl/eng/bw_ost_out.v
../../rtl/eng/bw_ost_ver.v
../../rtl/eng/bw_ost_modify.v
../../rtl/eng/bw_ost_seq.v
../../rtl/eng/bw_ost_commit.v
../../rtl/eng/bw_ost_decide.v
../../rtl/eng/bw_ost_apply.v
../../rtl/eng/bw_ost_ctrl.v
../../rtl/eng/bw_ost.v
../../rtl/eng/bw_eng_arb.v
../../rtl/eng/bw_eng.v
bw_formal_ost_book.sv
bw_formal_ost.sv
