# The stages, delay lines and final compare are read as black boxes on both sides. They come
# from the same files, so only the decoder's own logic (the traceback) is compared.
[gold]
verilog_defaults -add -I gold/rtl/include
read_verilog -lib gold/rtl/mlse/arx_mlse_acs.v
read_verilog -lib gold/rtl/mlse/arx_mlse_delay.v
read_verilog -lib gold/rtl/mlse/arx_mlse_stage.v
read_verilog gold/rtl/mlse/arx_mlse_decoder.v
prep -top arx_mlse_decoder

[gate]
verilog_defaults -add -I gold/rtl/include
read_verilog -lib gold/rtl/mlse/arx_mlse_acs.v
read_verilog -lib gold/rtl/mlse/arx_mlse_delay.v
read_verilog -lib gold/rtl/mlse/arx_mlse_stage.v
read_verilog gate/rtl/mlse/arx_mlse_decoder.v
prep -top arx_mlse_decoder

[strategy sat]
use sat
depth 2
