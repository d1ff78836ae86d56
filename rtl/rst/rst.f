hn_rst.sv
