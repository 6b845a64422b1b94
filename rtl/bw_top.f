+incdir+rtl
rtl/common/bw_crc32_step.v
rtl/common/bw_fifo.v
rtl/common/bw_op_fifo.v
rtl/ing/bw_ing.v
rtl/common/bw_ram_sp.v
rtl/common/bw_mul_pipe.v
rtl/prc/bw_prc_delay.v
rtl/prc/bw_prc_convert.v
rtl/prc/bw_prc.v
rtl/common/bw_ram_1r1w.v
rtl/ctl/bw_ctl_ends.v
rtl/ctl/bw_ctl_hold.v
rtl/ctl/bw_ctl_draw.v
rtl/ctl/bw_ctl_replay.v
rtl/ctl/bw_ctl_done.v
rtl/ctl/bw_ctl_send.v
rtl/ctl/bw_ctl_select.v
rtl/ctl/bw_ctl_exec.v
rtl/ctl/bw_ctl_phase.v
rtl/ctl/bw_ctl.v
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
rtl/unx/bw_unx_rows.v
rtl/unx/bw_unx_cand.v
rtl/unx/bw_unx_eval.v
rtl/unx/bw_unx_pick.v
rtl/unx/bw_unx_beyond.v
rtl/unx/bw_unx_view.v
rtl/unx/bw_unx_totals.v
rtl/unx/bw_unx_collar.v
rtl/unx/bw_unx_extra.v
rtl/unx/bw_unx_decide.v
rtl/unx/bw_unx_ind_job.v
rtl/unx/bw_unx_ind.v
rtl/unx/bw_unx.v
rtl/ind/bw_ind_port.v
rtl/ind/bw_ind.v
rtl/alc/bw_alc_walker.v
rtl/alc/bw_alc_head.v
rtl/alc/bw_alc.v
rtl/egr/bw_egr.v
rtl/csr/bw_csr_recip_check.v
rtl/csr/bw_csr_counters.v
rtl/csr/bw_csr_stage.v
rtl/csr/bw_csr_cmd.v
rtl/csr/bw_csr.v
rtl/top/bw_top.v
