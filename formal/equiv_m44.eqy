[gold]
verilog_defaults -add -I gold/rtl/include
read_verilog gold/rtl/common/arx_sync.v
read_verilog gold/rtl/common/arx_handshake_src.v
read_verilog gold/rtl/common/arx_handshake_dst.v
read_verilog gold/rtl/csr/arx_csr_apb.v
read_verilog gold/rtl/csr/arx_csr_rx.v
read_verilog gold/rtl/csr/arx_csr.v
prep -top arx_csr
flatten -noscopeinfo

[gate]
# the mutated table header is searched for ahead of the product's
verilog_defaults -add -I gate/rtl/include
verilog_defaults -add -I gold/rtl/include
read_verilog gold/rtl/common/arx_sync.v
read_verilog gold/rtl/common/arx_handshake_src.v
read_verilog gold/rtl/common/arx_handshake_dst.v
read_verilog gold/rtl/csr/arx_csr_apb.v
read_verilog gold/rtl/csr/arx_csr_rx.v
read_verilog gold/rtl/csr/arx_csr.v
prep -top arx_csr
flatten -noscopeinfo

# One partition per matched net instead of per bit. The default gives about 18,000 partitions
# and does not finish in 15 minutes. Scope cells are left out of the flattened netlist because
# the partitioner crashes when a merge rule names one.
[partition *]
merge /(.*)/ \1

[strategy sat]
use sat
depth 2
