[tasks]
step
chain

[options]
step: mode bmc
step: depth 1
chain: mode prove
chain: depth 2

[engines]
step: smtbmc yices
chain: smtbmc yices

[script]
chain: read -define CHAIN
read -formal -I. arx_defs.vh arx_mlse_acs.v arx_mlse_acs_formal.sv
prep -top arx_mlse_acs_formal

[files]
../rtl/include/arx_defs.vh
../rtl/mlse/arx_mlse_acs.v
arx_mlse_acs_formal.sv
