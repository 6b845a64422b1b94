+incdir+rtl
rtl/common/bw_ram_sp.v
rtl/common/bw_ram_1r1w.v
rtl/common/bw_fifo.v
rtl/common/bw_op_fifo.v
rtl/common/bw_mul_pipe.v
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
