// Allocator testbench in the build without the cold stream
module tb_hsw_write_alloc_nocold;
  tb_hsw_write_alloc #(.HotColdEn(1'b0)) u_tb ();
endmodule
