bind mz_ldpc_top mz_reset_exit_checker u_reset_exit_checker (.*);
