[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang nyl_trk_pkg.sv nyl_ram_parity.sv nyl_ram_1r1w_tracked.sv nyl_trk_ctx.sv nyl_trk_ctx_formal.sv --top nyl_trk_ctx_formal -G TrackedTable=1
prep -top nyl_trk_ctx_formal

[files]
rtl/nyl_trk_pkg.sv
rtl/nyl_ram_parity.sv
dv/trk/formal/nyl_ram_1r1w_tracked.sv
rtl/nyl_trk_ctx.sv
dv/trk/formal/nyl_trk_ctx_formal.sv
