rtl/pkg/tdbs_pkg.sv
rtl/pkg/tdbs_itfm_pkg.sv
rtl/common/tdbs_skid.sv
rtl/common/tdbs_fifo.sv
rtl/common/tdbs_ram_sp_tile.sv
rtl/common/tdbs_ram_sp.sv
rtl/common/tdbs_ram_1r1w_tile.sv
rtl/common/tdbs_ram_1r1w.sv
rtl/common/tdbs_fifo_ram.sv
rtl/common/tdbs_cordic_stage.sv
rtl/common/tdbs_div_iter.sv
rtl/common/tdbs_log_lut.sv
rtl/common/tdbs_exp_lut.sv
rtl/common/tdbs_cos_lut.sv
rtl/macros/bb/fakeram7_2048x39.sv
rtl/macros/bb/fakeram7_256x32.sv
rtl/macros/bb/fakeram7_128x64.sv
rtl/macros/bb/fakeram7_256x256.sv
rtl/macros/bb/fakeram7_64x256.sv
rtl/macros/bb/fakeram_256x128.sv
rtl/macros/bb/fakeram_256x64.sv
rtl/macros/bb/fakeregfile_128x64.sv
rtl/macros/bb/fakeregfile_64x64.sv
rtl/macros/bb/fakeregfile_32x46.sv
rtl/tdbs_dbf_pkg.sv
rtl/tdbs_dbsm_pkg.sv
rtl/tdbs_ego_pkg.sv
rtl/tdbs_ingest_pkg.sv
rtl/tdbs_cube_pkg.sv
rtl/tdbs_cfar.sv
rtl/tdbs_cfar_order.sv
rtl/tdbs_ctl.sv
rtl/tdbs_ctl_recq.sv
rtl/tdbs_ctl_regs.sv
rtl/tdbs_ctl_seq.sv
rtl/tdbs_ctl_stage.sv
rtl/tdbs_ctl_staged.sv
rtl/tdbs_ctl_tbl.sv
rtl/tdbs_cube.sv
rtl/tdbs_cube_rd.sv
rtl/tdbs_cube_rob.sv
rtl/tdbs_cube_wr.sv
rtl/tdbs_cube_wr_out.sv
rtl/tdbs_dbf.sv
rtl/tdbs_dbf_beam.sv
rtl/tdbs_dbf_beam_acc.sv
rtl/tdbs_dbf_beam_log.sv
rtl/tdbs_dbf_beam_peak.sv
rtl/tdbs_dbf_beam_power.sv
rtl/tdbs_dbf_beam_rotate.sv
rtl/tdbs_dbf_cal.sv
rtl/tdbs_dbf_cmw.sv
rtl/tdbs_dbf_front.sv
rtl/tdbs_dbf_merge.sv
rtl/tdbs_dbf_pick.sv
rtl/tdbs_dbf_quarter_rom.sv
rtl/tdbs_dbsm.sv
rtl/tdbs_dbsm_asin.sv
rtl/tdbs_dbsm_asin_stage.sv
rtl/tdbs_dbsm_classify.sv
rtl/tdbs_dbsm_reader.sv
rtl/tdbs_dbsm_rowbuf.sv
rtl/tdbs_dbsm_splat.sv
rtl/tdbs_dbsm_asin_lut.sv
rtl/tdbs_dbsm_trig_rom.sv
rtl/tdbs_dbsm_unwrap.sv
rtl/tdbs_dfft.sv
rtl/tdbs_dfft_out.sv
rtl/tdbs_dfft_stage.sv
rtl/tdbs_dfft_twiddle_rom.sv
rtl/tdbs_dfft_window.sv
rtl/tdbs_dma.sv
rtl/tdbs_dma_age.sv
rtl/tdbs_dma_out.sv
rtl/tdbs_dma_rd.sv
rtl/tdbs_dma_ring.sv
rtl/tdbs_dma_wbuf.sv
rtl/tdbs_dma_wr.sv
rtl/tdbs_ego_cos_rom.sv
rtl/tdbs_ego_mul.sv
rtl/tdbs_ego_cordic.sv
rtl/tdbs_ego_kinematics.sv
rtl/tdbs_ego_lane.sv
rtl/tdbs_ego_sums.sv
rtl/tdbs_ego_solve.sv
rtl/tdbs_ego_pair.sv
rtl/tdbs_ego_prep.sv
rtl/tdbs_ego_fit.sv
rtl/tdbs_ego.sv
rtl/tdbs_grid.sv
rtl/tdbs_grid_mul_iter.sv
rtl/tdbs_grid_out.sv
rtl/tdbs_grid_pose.sv
rtl/tdbs_grid_rot.sv
rtl/tdbs_grid_store.sv
rtl/tdbs_ingest.sv
rtl/tdbs_ingest_expand.sv
rtl/tdbs_itfm.sv
rtl/tdbs_itfm_read.sv
rtl/tdbs_itfm_taper.sv
rtl/tdbs_itfm_track.sv
rtl/tdbs_rfft.sv
rtl/tdbs_rfft_path.sv
rtl/tdbs_rfft_stage.sv
rtl/tdbs_rfft_twiddle_rom.sv
rtl/tdbs_rfft_window.sv
rtl/tdbs_top.sv
