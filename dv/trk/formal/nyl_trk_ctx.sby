[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang nyl_trk_pkg.sv nyl_ram_parity.sv nyl_ram_1r1w.sv nyl_trk_ctx.sv nyl_trk_ctx_formal.sv --top nyl_trk_ctx_formal
prep -top nyl_trk_ctx_formal

[files]
rtl/nyl_trk_pkg.sv
rtl/nyl_ram_parity.sv
rtl/nyl_ram_1r1w.sv
rtl/nyl_trk_ctx.sv
dv/trk/formal/nyl_trk_ctx_formal.sv
