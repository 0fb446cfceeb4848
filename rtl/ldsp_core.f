+incdir+rtl/include
rtl/common/ldsp_fifo.v
rtl/common/ldsp_secded_dec.v
rtl/common/ldsp_secded_enc.v
rtl/common/ldsp_sram_1p.v
rtl/common/ldsp_reset_sync.v
rtl/common/ldsp_sync.v
rtl/front/ldsp_align.v
rtl/front/ldsp_fetch.v
rtl/front/ldsp_fetch_buf.v
rtl/front/ldsp_loop_ctl.v
rtl/front/ldsp_loop_pred.v
rtl/front/ldsp_ptcm.v
rtl/pipe/ldsp_decode.v
rtl/pipe/ldsp_fwd.v
rtl/pipe/ldsp_issue.v
rtl/pipe/ldsp_read_err.v
rtl/pipe/ldsp_scalar.v
rtl/pipe/ldsp_scoreboard.v
rtl/pipe/ldsp_srf.v
rtl/vector/ldsp_acc.v
rtl/vector/ldsp_valu.v
rtl/vector/ldsp_valu_lane.v
rtl/vector/ldsp_vmac.v
rtl/vector/ldsp_vmac_acc.v
rtl/vector/ldsp_vmac_mul.v
rtl/vector/ldsp_vmac_rdo.v
rtl/vector/ldsp_vperm.v
rtl/vector/ldsp_vrf.v
rtl/vector/ldsp_vslot_e1.v
rtl/mem/ldsp_agu.v
rtl/mem/ldsp_dbank.v
rtl/mem/ldsp_dtcm.v
rtl/mem/ldsp_lsu.v
rtl/mem/ldsp_lsu_align.v
rtl/mem/ldsp_stbuf.v
rtl/mem/ldsp_tmr_reg.v
rtl/ctrl/ldsp_commit.v
rtl/ctrl/ldsp_ctrl_regs.v
rtl/ctrl/ldsp_errctl.v
rtl/ctrl/ldsp_errctl_count.v
rtl/ctrl/ldsp_inject.v
rtl/ctrl/ldsp_scrub.v
rtl/ctrl/ldsp_scrub_walk.v
rtl/ctrl/ldsp_repair.v
rtl/bus/ldsp_apb.v
rtl/bus/ldsp_axi.v
rtl/bus/ldsp_axi_beatq.v
rtl/bus/ldsp_axi_burst.v
rtl/bus/ldsp_axi_rd.v
rtl/bus/ldsp_axi_wr.v
rtl/top/ldsp_core.v
