nyl_ram_1r1w_checker.sv
nyl_code_table_checker.sv
nyl_banks_checker.sv
nyl_jobq_checker.sv
nyl_ingest_checker.sv
nyl_sched_checker.sv
nyl_cnu_checker.sv
nyl_edec_checker.sv
nyl_term_checker.sv
nyl_core_checker.sv
nyl_out_checker.sv
