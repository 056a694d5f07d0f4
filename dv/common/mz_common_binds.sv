// Checker binds for the common library.
bind mz_fifo mz_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .push_ready(push_ready),
    .push_data (push_data),
    .pop_valid (pop_valid),
    .pop_ready (pop_ready),
    .pop_data  (pop_data),
    .count     (count)
);

bind mz_ram_sp mz_ram_sp_checker #(
    .DEPTH(DEPTH),
    .LANES(LANES)
) u_ram_checker (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind mz_ram_1r1w mz_ram_1r1w_checker #(
    .DEPTH(DEPTH),
    .LANES(LANES)
) u_ram_checker (
    .clk  (clk),
    .re   (re),
    .raddr(raddr),
    .we   (we),
    .waddr(waddr)
);

bind mz_crc mz_crc_checker u_crc_checker (
    .clk     (clk),
    .rst_n   (rst_n),
    .clear   (clear),
    .valid   (valid),
    .poly_sel(poly_sel),
    .nbits   (nbits),
    .crc     (crc)
);
