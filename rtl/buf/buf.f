hn_buf.sv
