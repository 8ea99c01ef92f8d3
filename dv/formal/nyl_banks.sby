[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --allow-hierarchical-const nyl_pkg.sv nyl_ram_parity.sv nyl_ram_1r1w.sv nyl_banks.sv nyl_banks_formal.sv --top nyl_banks_formal
prep -top nyl_banks_formal

[files]
rtl/nyl_pkg.sv
rtl/nyl_ram_parity.sv
rtl/nyl_ram_1r1w.sv
rtl/nyl_banks.sv
dv/formal/nyl_banks_formal.sv
