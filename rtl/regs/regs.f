hn_regs.sv
