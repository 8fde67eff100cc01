+incdir+rtl/include
rtl/common/arx_sync.v
rtl/common/arx_reset_sync.v
rtl/ingress/arx_ingress.v
rtl/ffe/arx_ffe.v
rtl/slicer/arx_slicer.v
rtl/cdr/arx_cdr.v
rtl/decode/arx_decode.v
rtl/seq/arx_seq.v
rtl/top/arx_top.v
