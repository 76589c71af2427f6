+incdir+rtl/pkg
rtl/pkg/gve_pkg.sv
rtl/pkg/gve_job_pkg.sv
rtl/common/gve_fifo.sv
rtl/common/gve_skid.sv
rtl/common/gve_ram_sp.sv
rtl/common/gve_ram_1r1w.sv
rtl/bin/gve_bin_pkg.sv
rtl/bin/gve_bin_group.sv
rtl/bin/gve_bin.sv
rtl/xfm/gve_xfm_coef_pkg.sv
rtl/xfm/gve_xfm_pkg.sv
rtl/xfm/gve_xfm_resid.sv
rtl/xfm/gve_xfm_line.sv
rtl/xfm/gve_xfm_mac.sv
rtl/xfm/gve_xfm_tpose.sv
rtl/xfm/gve_xfm_quant.sv
rtl/xfm/gve_xfm_scan.sv
rtl/xfm/gve_xfm.sv
rtl/inv/gve_inv_pkg.sv
rtl/inv/gve_inv_fill.sv
rtl/inv/gve_inv_sched.sv
rtl/inv/gve_inv_front.sv
rtl/inv/gve_inv_dp.sv
rtl/inv/gve_inv_tbuf.sv
rtl/inv/gve_inv_rob.sv
rtl/inv/gve_inv_recon.sv
rtl/inv/gve_inv.sv
rtl/cabac/gve_cabac_pkg.sv
rtl/cabac/gve_cabac_ctx.sv
rtl/cabac/gve_cabac_range.sv
rtl/cabac/gve_cabac_low.sv
rtl/cabac/gve_cabac_carry.sv
rtl/cabac/gve_cabac_out.sv
rtl/cabac/gve_cabac.sv
rtl/fetch/gve_fetch_pkg.sv
rtl/fetch/gve_fetch_walk.sv
rtl/fetch/gve_fetch_axi.sv
rtl/fetch/gve_fetch_src_buf.sv
rtl/fetch/gve_fetch_src_port.sv
rtl/fetch/gve_fetch_src_jobs.sv
rtl/fetch/gve_fetch_cand_parse.sv
rtl/fetch/gve_fetch_cand_buf.sv
rtl/fetch/gve_fetch_cand_port.sv
rtl/fetch/gve_fetch_cand.sv
rtl/fetch/gve_fetch.sv
rtl/rate/gve_rate_tables_pkg.sv
rtl/rate/gve_rate_pkg.sv
rtl/dec/gve_dec_pkg.sv
rtl/rate/gve_rate_banks.sv
rtl/rate/gve_rate_walk.sv
rtl/rate/gve_rate_cost.sv
rtl/rate/gve_rate_lane.sv
rtl/rate/gve_rate.sv
rtl/dec/gve_dec_cost.sv
rtl/dec/gve_dec_slots.sv
rtl/dec/gve_dec_record.sv
rtl/dec/gve_dec_sfifo.sv
rtl/dec/gve_dec_mpm.sv
rtl/dec/gve_dec_cand.sv
rtl/dec/gve_dec_issue.sv
rtl/dec/gve_dec_choice.sv
rtl/dec/gve_dec_commit.sv
rtl/dec/gve_dec_request.sv
rtl/dec/gve_dec_seq_pkg.sv
rtl/dec/gve_dec_seq.sv
rtl/dec/gve_dec_winner.sv
rtl/dec/gve_dec_stop.sv
rtl/dec/gve_dec_tree.sv
rtl/dec/gve_dec.sv
rtl/regs/gve_regs_pkg.sv
rtl/regs/gve_regs_queue.sv
rtl/regs/gve_regs.sv
rtl/pack/gve_pack_pkg.sv
rtl/pack/gve_pack_stream.sv
rtl/pack/gve_pack_bursts.sv
rtl/pack/gve_pack_recon.sv
rtl/pack/gve_pack_axi.sv
rtl/pack/gve_pack.sv
rtl/nbr/gve_nbr_pkg.sv
rtl/intra/gve_intra_pkg.sv
rtl/intra/gve_intra_presel_pkg.sv
rtl/nbr/gve_nbr_edge.sv
rtl/nbr/gve_nbr_query.sv
rtl/nbr/gve_nbr_recon.sv
rtl/nbr/gve_nbr_ref.sv
rtl/nbr/gve_nbr_commit.sv
rtl/nbr/gve_nbr_wout.sv
rtl/nbr/gve_nbr.sv
rtl/intra/gve_intra_line.sv
rtl/intra/gve_intra_window.sv
rtl/intra/gve_intra_pred.sv
rtl/intra/gve_intra_core.sv
rtl/intra/gve_intra_presel_line.sv
rtl/intra/gve_intra_presel_pred.sv
rtl/intra/gve_intra_presel_satd.sv
rtl/intra/gve_intra_presel_load.sv
rtl/intra/gve_intra_presel_sched.sv
rtl/intra/gve_intra_presel.sv
rtl/intra/gve_intra.sv
rtl/gve_top.sv
