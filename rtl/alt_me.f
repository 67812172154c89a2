alt_me_pkg.sv
-F common.f
alt_me_fetch_pkg.sv
alt_me_fme_pkg.sv
alt_me_regs.sv
alt_me_ctu_maps.sv
alt_me_ctu_ctrl.sv
alt_me_fetch_plan.sv
alt_me_fetch_issue.sv
alt_me_fetch_unpack.sv
alt_me_fetch_write.sv
alt_me_fetch.sv
alt_me_win_store.sv
alt_me_cur_store.sv
-F alt_me_tz.f
alt_me_interp_horz.sv
alt_me_interp_column.sv
alt_me_interp_vert.sv
alt_me_interp.sv
alt_me_fme_lane.sv
alt_me_fme_tree.sv
alt_me_fme_rate.sv
alt_me_fme_select.sv
alt_me_fme_cost.sv
alt_me_cluster.sv
alt_me_part_tables.sv
alt_me_partition.sv
alt_me_top.sv
