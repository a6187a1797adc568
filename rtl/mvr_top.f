-f rtl/common.f
rtl/mvr_regs.sv
rtl/mvr_ras.sv
rtl/mvr_axi_shared.sv
rtl/mvr_fe_ring.sv
rtl/mvr_fe_check.sv
rtl/mvr_fe_lutdma.sv
rtl/mvr_fe_recq.sv
rtl/mvr_frontend.sv
rtl/mvr_tr_mac.sv
rtl/mvr_tr_quot.sv
rtl/mvr_tr_fit.sv
rtl/mvr_tr_setup.sv
rtl/mvr_tr_search.sv
rtl/mvr_tr_seq.sv
rtl/mvr_traverse.sv
rtl/mvr_vf_opq.sv
rtl/mvr_vf_addr.sv
rtl/mvr_vf_bmp.sv
rtl/mvr_vf_rob.sv
rtl/mvr_vf_pack.sv
rtl/mvr_vfetch.sv
rtl/mvr_sb_fill.sv
rtl/mvr_sb_plane.sv
rtl/mvr_sb_drop.sv
rtl/mvr_sb_issue.sv
rtl/mvr_sb_select.sv
rtl/mvr_slicebuf.sv
rtl/mvr_ip_lerp.sv
rtl/mvr_interp.sv
rtl/mvr_gr_delay.sv
rtl/mvr_gr_lane.sv
rtl/mvr_gradient.sv
rtl/mvr_cl_region.sv
rtl/mvr_classify.sv
rtl/mvr_il_light.sv
rtl/mvr_illum.sv
rtl/mvr_co_bhash.sv
rtl/mvr_co_bsign.sv
rtl/mvr_co_blend.sv
rtl/mvr_co_opaque.sv
rtl/mvr_co_lane.sv
rtl/mvr_co_strips.sv
rtl/mvr_co_clear.sv
rtl/mvr_co_drain.sv
rtl/mvr_co_load.sv
rtl/mvr_co_bounds.sv
rtl/mvr_co_flag_port.sv
rtl/mvr_co_needmap.sv
rtl/mvr_co_ahead.sv
rtl/mvr_composite.sv
rtl/mvr_wp_walk.sv
rtl/mvr_wp_fill.sv
rtl/mvr_wp_cache.sv
rtl/mvr_wp_filter.sv
rtl/mvr_wp_write.sv
rtl/mvr_warp.sv
rtl/mvr_top.sv
