// Victim bucket and close-order lists
//
// Holds the links of the 32 valid-count bucket lists and of the close-order list, with each list's head and tail
// in flops and the links in RAMs. The selector's list operation reads the links of its superblock, then unlinks it
// from its old bucket and links it at the tail of the new one in the following cycles.
module hsw_victim_lists
  import hsw_pkg::*;
#(
    parameter int unsigned NumBuckets = 32
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      format_i,
    // Link read of the operation's superblock
    input  logic                                      link_rd_req_i,
    input  sb_id_t                                    link_rd_addr_i,
    // Operation steps
    input  sb_id_t                                    sb_i,
    input  logic                                      unlink_i,
    input  logic                                      in_list_i,
    input  logic      [$clog2(NumBuckets)-1:0]        old_bucket_i,
    input  logic                                      link_i,
    input  logic      [$clog2(NumBuckets)-1:0]        new_bucket_i,
    input  logic                                      close_unlink_i,
    input  logic                                      close_link_i,
    // Heads
    output sb_id_t    [        NumBuckets-1:0]        head_o,
    output logic      [        NumBuckets-1:0]        nonempty_o,
    output sb_id_t                                    close_head_o,
    output logic                                      close_nonempty_o
);

  `include "hsw_assert.svh"

  // Link RAMs
  sb_id_t next_rdata;
  sb_id_t prev_rdata;
  logic   next_wr_req;
  sb_id_t next_wr_addr;
  sb_id_t next_wdata;
  logic   prev_wr_req;
  sb_id_t prev_wr_addr;
  sb_id_t prev_wdata;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_next_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req_i),
      .rd_addr_i(link_rd_addr_i),
      .rd_data_o(next_rdata),
      .wr_req_i (next_wr_req),
      .wr_addr_i(next_wr_addr),
      .wr_data_i(next_wdata)
  );

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_prev_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req_i),
      .rd_addr_i(link_rd_addr_i),
      .rd_data_o(prev_rdata),
      .wr_req_i (prev_wr_req),
      .wr_addr_i(prev_wr_addr),
      .wr_data_i(prev_wdata)
  );

  // Close-order list, read beside the bucket links
  sb_id_t close_next_rdata;
  sb_id_t close_prev_rdata;
  logic   close_next_wr_req;
  sb_id_t close_next_wr_addr;
  sb_id_t close_next_wdata;
  logic   close_prev_wr_req;
  sb_id_t close_prev_wr_addr;
  sb_id_t close_prev_wdata;

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_close_next_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req_i),
      .rd_addr_i(link_rd_addr_i),
      .rd_data_o(close_next_rdata),
      .wr_req_i (close_next_wr_req),
      .wr_addr_i(close_next_wr_addr),
      .wr_data_i(close_next_wdata)
  );

  hsw_ram_1r1w #(
      .Depth(NumSuperblocks),
      .Width(SbIdWidth)
  ) u_close_prev_ram (
      .clk_i    (clk_i),
      .rd_req_i (link_rd_req_i),
      .rd_addr_i(link_rd_addr_i),
      .rd_data_o(close_prev_rdata),
      .wr_req_i (close_prev_wr_req),
      .wr_addr_i(close_prev_wr_addr),
      .wr_data_i(close_prev_wdata)
  );

  // Bucket heads and tails
  sb_id_t [NumBuckets-1:0] head_q;
  sb_id_t [NumBuckets-1:0] tail_q;
  logic [NumBuckets-1:0] nonempty_q;
  logic unlink_head;
  logic unlink_tail;

  assign unlink_head = head_q[old_bucket_i] == sb_i;
  assign unlink_tail = tail_q[old_bucket_i] == sb_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q     <= '0;
      tail_q     <= '0;
      nonempty_q <= '0;
    end else if (format_i) begin
      nonempty_q <= '0;
    end else if (unlink_i) begin
      // A removal of something not listed (a forced pick) changes nothing
      if (in_list_i) begin
        if (unlink_head && unlink_tail) begin
          nonempty_q[old_bucket_i] <= 1'b0;
        end else if (unlink_head) begin
          head_q[old_bucket_i] <= next_rdata;
        end else if (unlink_tail) begin
          tail_q[old_bucket_i] <= prev_rdata;
        end
      end
    end else if (link_i) begin
      if (!nonempty_q[new_bucket_i]) begin
        head_q[new_bucket_i]     <= sb_i;
        nonempty_q[new_bucket_i] <= 1'b1;
      end
      tail_q[new_bucket_i] <= sb_i;
    end
  end

  assign head_o = head_q;
  assign nonempty_o = nonempty_q;

  // Pointer writes
  always_comb begin
    next_wr_req  = 1'b0;
    next_wr_addr = prev_rdata;
    next_wdata   = next_rdata;
    prev_wr_req  = 1'b0;
    prev_wr_addr = next_rdata;
    prev_wdata   = prev_rdata;
    if (unlink_i && in_list_i && !unlink_head && !unlink_tail) begin
      next_wr_req = 1'b1;
      prev_wr_req = 1'b1;
    end else if (link_i && nonempty_q[new_bucket_i]) begin
      next_wr_req  = 1'b1;
      next_wr_addr = tail_q[new_bucket_i];
      next_wdata   = sb_i;
      prev_wr_req  = 1'b1;
      prev_wr_addr = sb_i;
      prev_wdata   = tail_q[new_bucket_i];
    end
  end

  // Close-order list
  sb_id_t close_head_q;
  sb_id_t close_tail_q;
  logic close_nonempty_q;
  logic close_unlink_head;
  logic close_unlink_tail;

  assign close_unlink_head = close_head_q == sb_i;
  assign close_unlink_tail = close_tail_q == sb_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_head_q     <= '0;
      close_tail_q     <= '0;
      close_nonempty_q <= 1'b0;
    end else if (format_i) begin
      close_nonempty_q <= 1'b0;
    end else begin
      if (close_unlink_i) begin
        if (close_unlink_head && close_unlink_tail) begin
          close_nonempty_q <= 1'b0;
        end else if (close_unlink_head) begin
          close_head_q <= close_next_rdata;
        end else if (close_unlink_tail) begin
          close_tail_q <= close_prev_rdata;
        end
      end
      if (close_link_i) begin
        if (!close_nonempty_q) begin
          close_head_q     <= sb_i;
          close_nonempty_q <= 1'b1;
        end
        close_tail_q <= sb_i;
      end
    end
  end

  assign close_head_o = close_head_q;
  assign close_nonempty_o = close_nonempty_q;

  always_comb begin
    close_next_wr_req  = 1'b0;
    close_next_wr_addr = close_prev_rdata;
    close_next_wdata   = close_next_rdata;
    close_prev_wr_req  = 1'b0;
    close_prev_wr_addr = close_next_rdata;
    close_prev_wdata   = close_prev_rdata;
    if (close_unlink_i && !close_unlink_head && !close_unlink_tail) begin
      close_next_wr_req = 1'b1;
      close_prev_wr_req = 1'b1;
    end else if (close_link_i && close_nonempty_q) begin
      close_next_wr_req  = 1'b1;
      close_next_wr_addr = close_tail_q;
      close_next_wdata   = sb_i;
      close_prev_wr_req  = 1'b1;
      close_prev_wr_addr = sb_i;
      close_prev_wdata   = close_tail_q;
    end
  end

  // Checks
  `HSW_ASSERT(OneStepAtATime, !(unlink_i && link_i))
  `HSW_ASSERT(UnlinkFromNonEmpty, unlink_i && in_list_i |-> nonempty_q[old_bucket_i])
  `HSW_ASSERT_KNOWN(LinkReadKnown, link_rd_req_i)

endmodule
