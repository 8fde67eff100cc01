[tasks]
order
progress
reach

[options]
order: mode prove
progress: mode prove
progress: depth 40
reach: mode cover
reach: depth 40

[engines]
order: abc pdr
progress: smtbmc yices
reach: smtbmc yices

[script]
order: read_slang -D FORMAL -I. arx_defs.vh arx_seq.v arx_seq_sva.sv arx_seq_formal.sv --top arx_seq_formal
progress: read_slang -D FORMAL -D SHORT_LIMITS -I. arx_defs.vh arx_seq.v arx_seq_sva.sv arx_seq_formal.sv --top arx_seq_formal
reach: read_slang -D FORMAL -D SHORT_LIMITS -D REACH -I. arx_defs.vh arx_seq.v arx_seq_sva.sv arx_seq_formal.sv --top arx_seq_formal
order: chformal -assert -remove arx_seq_formal/*stage_progress
progress: chformal -assert -remove t:$check arx_seq_formal/*stage_progress %d
prep -top arx_seq_formal

[files]
../rtl/include/arx_defs.vh
../rtl/seq/arx_seq.v
../rtl/sva/arx_seq_sva.sv
arx_seq_formal.sv
