// Enterprise build of the completion engine testbench, under a top name of its own.
module tb_hn_fv_cpl_ent;
  tb_hn_fv_cpl u_tb ();
endmodule
