rtl/sva/arx_ingress_sva.sv
rtl/sva/arx_ffe_sva.sv
rtl/sva/arx_table_sva.sv
rtl/sva/arx_slicer_sva.sv
rtl/sva/arx_cdr_sva.sv
rtl/sva/arx_retime_sva.sv
rtl/sva/arx_decode_sva.sv
rtl/sva/arx_seq_sva.sv
rtl/sva/arx_tical_sva.sv
rtl/sva/arx_adapt_sva.sv
rtl/sva/arx_mlse_stage_sva.sv
rtl/sva/arx_mlse_sva.sv
rtl/sva/arx_mon_sva.sv
rtl/sva/arx_csr_sva.sv
rtl/sva/arx_gain_sva.sv
