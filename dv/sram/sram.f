dv/checkers/cv_sram_ctrl_sva.sv
dv/checkers/cv_scrubber_sva.sv
dv/checkers/cv_sram_queue_sva.sv
dv/checkers/cv_cover_points_sram.sv
dv/sram/cv_sram_tb_pkg.sv
dv/sram/cv_sram_txn.sv
dv/sram/cv_sram_ram_probe.sv
dv/sram/cv_sram_queue_probe.sv
dv/sram/cv_sram_tb.sv
dv/sram/cv_sram_dpi.c
dv/model/cv_secded.c
