dv/checkers/cm_fifo_checker.sv
