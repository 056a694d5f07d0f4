module tb_mz_top_loopback;

  tb_mz_ldpc_top u_bench ();

endmodule

bind mz_top_loopback mz_top_checker u_top_checker (.*);
