+incdir+rtl/include
rtl/gfl_reset_sync.v
rtl/gfl_ram_1rw.v
rtl/gfl_ram_1r1w.v
rtl/gfl_regs_counter.v
rtl/gfl_regs_events.v
rtl/gfl_regs.v
rtl/gfl_link_ctrl.v
rtl/gfl_crc32.v
rtl/gfl_spray_newbuf.v
rtl/gfl_spray_intake.v
rtl/gfl_spray_ingress.v
rtl/gfl_spray_dispatch.v
rtl/gfl_spray_ctrl.v
rtl/gfl_spray_lane.v
rtl/gfl_spray.v
rtl/gfl_replay_nak.v
rtl/gfl_replay_ctrl.v
rtl/gfl_replay_bank.v
rtl/gfl_replay_output.v
rtl/gfl_replay.v
rtl/gfl_fec_enc.v
rtl/gfl_align.v
rtl/gfl_gf_mul.v
rtl/gfl_rs_syndrome.v
rtl/gfl_rs_ribm.v
rtl/gfl_rs_roots.v
rtl/gfl_rs_forney.v
rtl/gfl_rs_dec.v
rtl/gfl_rx_lane.v
rtl/gfl_rx_merge.v
rtl/gfl_rx_check.v
rtl/gfl_rx_thermo.v
rtl/gfl_rx_loss.v
rtl/gfl_rx_nak.v
rtl/gfl_rx_health.v
rtl/gfl_rx_extract.v
rtl/gfl_reseq_window.v
rtl/gfl_reseq_bank.v
rtl/gfl_reseq_release.v
rtl/gfl_reseq_slice.v
rtl/gfl_reseq.v
rtl/gfl_top.v
