[options]
mode cover
depth 34

[engines]
smtbmc yices

[script]
read_slang nyl_trk_pkg.sv nyl_trk_queue.sv nyl_trk_regs.sv nyl_trk_regs_formal.sv --top nyl_trk_regs_formal
prep -top nyl_trk_regs_formal

[files]
rtl/nyl_trk_pkg.sv
rtl/nyl_trk_queue.sv
rtl/nyl_trk_regs.sv
dv/trk/formal/nyl_trk_regs_formal.sv
