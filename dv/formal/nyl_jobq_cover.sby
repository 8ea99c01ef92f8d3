[options]
mode cover
depth 14

[engines]
smtbmc yices

[script]
read_slang nyl_pkg.sv nyl_jobq_queue.sv nyl_jobq.sv nyl_jobq_formal.sv --top nyl_jobq_formal
prep -top nyl_jobq_formal

[files]
rtl/nyl_pkg.sv
rtl/nyl_jobq_queue.sv
rtl/nyl_jobq.sv
dv/formal/nyl_jobq_formal.sv
