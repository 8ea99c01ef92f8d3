[options]
mode cover
depth 24

[engines]
smtbmc yices

[script]
read_slang nyl_pkg.sv nyl_sched.sv nyl_sched_formal_cnu.sv nyl_sched_formal.sv --top nyl_sched_formal -G MaxLayers=2 -G MaxDegree=2 -G NumColumns=2
prep -top nyl_sched_formal

[files]
rtl/nyl_pkg.sv
rtl/nyl_sched.sv
dv/formal/nyl_sched_formal_cnu.sv
dv/formal/nyl_sched_formal.sv
