+incdir+rtl
rtl/common/bw_crc32_step.v
rtl/common/bw_ram_sp.v
rtl/common/bw_ram_1r1w.v
rtl/common/bw_fifo.v
rtl/common/bw_op_fifo.v
rtl/oid/bw_oid_hash.v
rtl/oid/bw_oid_stash.v
rtl/oid/bw_oid_chain.v
rtl/oid/bw_oid.v
rtl/lvl/bw_lvl_hash.v
rtl/lvl/bw_lvl_pick.v
rtl/lvl/bw_lvl.v
rtl/bmp/bw_bmp_walker.v
rtl/bmp/bw_bmp.v
rtl/agg/bw_agg.v
rtl/eng/bw_ost_free.v
rtl/eng/bw_ost_msg.v
rtl/eng/bw_ost_store.v
rtl/eng/bw_ost_queue.v
rtl/eng/bw_ost_add.v
rtl/eng/bw_ost_remove.v
rtl/eng/bw_ost_front.v
rtl/eng/bw_ost_ahead.v
rtl/eng/bw_ost_cache.v
rtl/eng/bw_ost_writes.v
rtl/eng/bw_ost_out.v
rtl/eng/bw_ost_ver.v
rtl/eng/bw_ost_modify.v
rtl/eng/bw_ost_seq.v
rtl/eng/bw_ost_commit.v
rtl/eng/bw_ost_decide.v
rtl/eng/bw_ost_apply.v
rtl/eng/bw_ost_ctrl.v
rtl/eng/bw_ost.v
rtl/eng/bw_eng_arb.v
rtl/eng/bw_eng.v
formal/ost/bw_formal_ost_queue.sv
