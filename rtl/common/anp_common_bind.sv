bind anp_reset_sync anp_reset_sync_chk #(
    .STAGES(STAGES)
) u_reset_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);

bind anp_ram_sp anp_ram_sp_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk  (clk),
    .en   (en),
    .we   (we),
    .addr (addr),
    .wdata(wdata),
    .rdata(rdata)
);

bind anp_ram_1r1w anp_ram_1r1w_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ram_1r1w_chk (
    .clk       (clk),
    .write_en  (write_en),
    .write_addr(write_addr),
    .write_data(write_data),
    .read_en   (read_en),
    .read_addr (read_addr),
    .read_data (read_data)
);

bind anp_fifo anp_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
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

bind anp_skid anp_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

// upstream holds only the low bits of an offer, the stage holds all of its output
bind anp_input_stage anp_input_stage_chk #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .SPACED(SPACED),
    .HELD_W(HELD_W)
) u_input_stage_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .enable   (enable),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data[HELD_W-1:0]),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
