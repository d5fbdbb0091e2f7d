+define+TB_TOP_VERILATOR_ROWS
