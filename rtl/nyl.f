nyl_pkg.sv
nyl_rst_sync.sv
nyl_ram_parity.sv
nyl_ram_1r1w.sv
nyl_ram_1p.sv
nyl_shift.sv
nyl_popcount.sv
nyl_crc32.sv
nyl_code_table.sv
nyl_banks.sv
nyl_jobq_queue.sv
nyl_jobq.sv
nyl_ingest_walk.sv
nyl_ingest.sv
nyl_sched.sv
nyl_cnu_read.sv
nyl_edec.sv
nyl_cnu_write.sv
nyl_cnu.sv
nyl_term.sv
nyl_core.sv
nyl_out.sv
nyl_top.sv
