// =============================================================================
// cq_files.f  Source list shared by every build
// =============================================================================
rtl/cq_pkg.sv
rtl/units/cq_uf_pkg.sv
rtl/units/cq_grow_pkg.sv
rtl/units/cq_peel_pkg.sv
rtl/if/cq_bank_if.sv
rtl/if/cq_arm_if.sv
rtl/if/cq_desc_if.sv
rtl/if/cq_defect_if.sv
rtl/if/cq_carry_if.sv
rtl/if/cq_graph_if.sv
rtl/if/cq_uf_if.sv
rtl/if/cq_edge_if.sv
rtl/if/cq_correction_if.sv
rtl/if/cq_commit_if.sv
rtl/if/cq_record_if.sv
rtl/if/cq_status_if.sv
rtl/if/cq_reg_if.sv
rtl/common/cq_sram_pkg.sv
rtl/common/cq_sram_2p.sv
rtl/common/cq_fifo.sv
rtl/units/cq_cfg.sv
rtl/units/cq_cfg_bank.sv
rtl/units/cq_cfg_validate.sv
rtl/units/cq_egress.sv
rtl/units/cq_frame.sv
rtl/units/cq_frame_release.sv
rtl/units/cq_frame_store.sv
rtl/units/cq_graph.sv
rtl/units/cq_graph_query.sv
rtl/units/cq_grow.sv
rtl/units/cq_grow_collapse.sv
rtl/units/cq_grow_datapath.sv
rtl/units/cq_grow_collect.sv
rtl/units/cq_grow_lane.sv
rtl/units/cq_grow_queue.sv
rtl/units/cq_grow_reach.sv
rtl/units/cq_grow_support.sv
rtl/units/cq_grow_wide_queue.sv
rtl/units/cq_ingress.sv
rtl/units/cq_ingress_events.sv
rtl/units/cq_ingress_queue.sv
rtl/units/cq_peel.sv
rtl/units/cq_peel_schedule.sv
rtl/units/cq_peel_release.sv
rtl/units/cq_peel_tree.sv
rtl/units/cq_peel_lookup.sv
rtl/units/cq_peel_marks.sv
rtl/units/cq_peel_reverse.sv
rtl/units/cq_status.sv
rtl/units/cq_uf.sv
rtl/units/cq_uf_assign.sv
rtl/units/cq_uf_bank.sv
rtl/units/cq_uf_commit.sv
rtl/units/cq_uf_schedule.sv
rtl/units/cq_uf_side.sv
rtl/units/cq_uf_walker.sv
rtl/units/cq_window.sv
rtl/units/cq_window_load.sv
rtl/units/cq_window_queue.sv
rtl/units/cq_window_stream.sv
rtl/cq_top.sv
