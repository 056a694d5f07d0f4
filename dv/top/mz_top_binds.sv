bind mz_ldpc_top mz_top_checker u_top_checker (.*);
