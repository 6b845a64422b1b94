+incdir+rtl
rtl/common/bw_fifo.v
rtl/common/bw_ram_sp.v
rtl/common/bw_ram_1r1w.v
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
