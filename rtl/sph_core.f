+incdir+rtl/include
rtl/pkg/sph_pkg.sv
rtl/sf/sph_sf_pkg.sv
rtl/regs/sph_regs_pkg.sv
rtl/engine/sph_engine_pkg.sv
rtl/common/sph_fifo.sv
rtl/common/sph_rr_arb.sv
rtl/common/sph_rst_sync.sv
rtl/common/sph_secded_enc.sv
rtl/common/sph_secded_dec.sv
rtl/common/sph_ram_sp.sv
rtl/common/sph_ram_1r1w.sv
rtl/front/sph_ingress_credit.sv
rtl/front/sph_ingress_grant.sv
rtl/front/sph_ingress_park.sv
rtl/front/sph_ingress_lane_r.sv
rtl/front/sph_ingress_lane_e.sv
rtl/front/sph_ingress.sv
rtl/front/sph_hazard.sv
rtl/sf/sph_sf_word_enc.sv
rtl/sf/sph_sf_init.sv
rtl/sf/sph_sf_queue.sv
rtl/sf/sph_sf_busy.sv
rtl/sf/sph_sf_victim.sv
rtl/sf/sph_sf_lookup.sv
rtl/sf/sph_sf_bank.sv
rtl/sf/sph_sf_pipe.sv
rtl/engine/sph_engine_arb.sv
rtl/engine/sph_decide.sv
rtl/engine/sph_snoop_collect.sv
rtl/engine/sph_snoop.sv
rtl/engine/sph_tracker_slot.sv
rtl/engine/sph_tracker_name.sv
rtl/engine/sph_tracker_plan.sv
rtl/engine/sph_tracker_absorb.sv
rtl/engine/sph_tracker_victim.sv
rtl/engine/sph_tracker_stash.sv
rtl/engine/sph_tracker.sv
rtl/engine/sph_done_ack.sv
rtl/engine/sph_engine_release.sv
rtl/engine/sph_engine_decide.sv
rtl/engine/sph_engine_ports.sv
rtl/engine/sph_engine_err.sv
rtl/engine/sph_tracker_array.sv
rtl/bi/sph_bi_slot.sv
rtl/bi/sph_bi_engine.sv
rtl/data/sph_atomic_alu.sv
rtl/data/sph_mem_modify.sv
rtl/data/sph_mem_rd.sv
rtl/data/sph_mem_wb.sv
rtl/data/sph_mem_wb_issue.sv
rtl/data/sph_mem_axi.sv
rtl/data/sph_data_buf.sv
rtl/data/sph_rsp_router.sv
rtl/io/sph_io_bridge_addr.sv
rtl/io/sph_io_bridge.sv
rtl/regs/sph_err_log.sv
rtl/regs/sph_regs.sv
rtl/top/sph_top.sv
