[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang nyl_pkg.sv nyl_crc32.sv nyl_out.sv nyl_out_formal.sv --top nyl_out_formal
prep -top nyl_out_formal

[files]
rtl/nyl_pkg.sv
rtl/nyl_crc32.sv
rtl/nyl_out.sv
dv/formal/nyl_out_formal.sv
