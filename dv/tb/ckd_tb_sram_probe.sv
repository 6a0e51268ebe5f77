module ckd_tb_sram_probe (
    input logic clk_i,
    input logic select_i
);

  always @(posedge clk_i) if (select_i === 1'b1) ckd_tb_pkg::sram_selects++;

endmodule

bind fakeram7_64x21 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_64x25 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_64x28 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_64x256 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_128x64 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_256x32 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_256x34 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_256x256 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeram7_2048x39 ckd_tb_sram_probe sram_probe (
    .clk_i   (clk),
    .select_i(ce_in)
);
bind fakeregfile_128x64 ckd_tb_sram_probe read_probe (
    .clk_i   (rclk),
    .select_i(ren_in)
);
bind fakeregfile_128x64 ckd_tb_sram_probe write_probe (
    .clk_i   (wclk),
    .select_i(wen_in)
);
bind fakeregfile_32x46 ckd_tb_sram_probe read_probe (
    .clk_i   (rclk),
    .select_i(ren_in)
);
bind fakeregfile_32x46 ckd_tb_sram_probe write_probe (
    .clk_i   (wclk),
    .select_i(wen_in)
);
bind fakeregfile_64x64 ckd_tb_sram_probe read_probe (
    .clk_i   (rclk),
    .select_i(ren_in)
);
bind fakeregfile_64x64 ckd_tb_sram_probe write_probe (
    .clk_i   (wclk),
    .select_i(wen_in)
);
