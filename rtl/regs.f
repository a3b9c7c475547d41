+incdir+rtl
rtl/dm_regs_axil.v
rtl/dm_regs_page.v
rtl/dm_regs_chan.v
rtl/dm_regs_glob.v
rtl/dm_regs_time.v
rtl/dm_regs_acq.v
rtl/dm_regs_fe.v
rtl/dm_regs_ifm.v
rtl/dm_regs_ring.v
rtl/dm_regs_overrun.v
rtl/dm_regs.v
