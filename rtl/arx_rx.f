+incdir+rtl/include
rtl/common/arx_sync.v
rtl/common/arx_reset_sync.v
rtl/common/arx_handshake_src.v
rtl/common/arx_handshake_dst.v
rtl/common/arx_count.v
rtl/common/arx_lead_one.v
rtl/common/arx_ram_sp.v
rtl/ingress/arx_ingress.v
rtl/ffe/arx_ffe_csa_tree.v
rtl/ffe/arx_ffe_group.v
rtl/ffe/arx_ffe_word.v
rtl/ffe/arx_ffe.v
rtl/table/arx_table.v
rtl/slicer/arx_slicer.v
rtl/cdr/arx_cdr_adder_tree.v
rtl/cdr/arx_cdr_ted.v
rtl/cdr/arx_cdr.v
rtl/retime/arx_retime.v
rtl/decode/arx_decode.v
rtl/seq/arx_seq.v
rtl/tical/arx_tical_slice.v
rtl/tical/arx_tical_skew.v
rtl/tical/arx_tical_reduce.v
rtl/tical/arx_tical_common.v
rtl/tical/arx_tical.v
rtl/adapt/arx_adapt_integrator.v
rtl/adapt/arx_adapt_sample.v
rtl/adapt/arx_adapt_gain.v
rtl/adapt/arx_adapt.v
rtl/mlse/arx_mlse_delay.v
rtl/mlse/arx_mlse_bm.v
rtl/mlse/arx_mlse_acs.v
rtl/mlse/arx_mlse_stage.v
rtl/mlse/arx_mlse_decoder.v
rtl/mlse/arx_mlse.v
rtl/mon/arx_mon_counter.v
rtl/mon/arx_mon_prbs.v
rtl/mon/arx_mon_hist.v
rtl/mon/arx_mon_stats.v
rtl/mon/arx_mon.v
rtl/csr/arx_csr_apb.v
rtl/csr/arx_csr_rx.v
rtl/csr/arx_csr.v
rtl/top/arx_top.v
