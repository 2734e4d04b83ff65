// Superblock contexts of one write stream
//
// A context holds one superblock from its install to its close: the header its page 0 carries, its footer size, and
// counts of the data and footer die-pages still in flight. When the walk leaves the data die-pages it also asks the
// footer writer to zero the footer entries past the last slot, and that fill counts as one more data die-page. Once
// every data die-page has been written to staging and the footer writer holds no staging write of this context, the
// footer is released to the program issue and the close sequence is taken. The superblock closes when its last footer
// die-page has completed.
module hsw_alloc_sb_track
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input seq_t seq_cur_i,

    // Install
    output logic          ctx_free_o,
    input  logic          install_valid_i,
    input  sb_id_t        install_sb_i,
    input  erase_count_t  install_erase_i,
    input  seq_t          install_open_seq_i,
    input  footer_units_t install_footer_i,
    output ctx_t          install_ctx_o,

    // Walk of the current superblock
    input ctx_t walk_ctx_i,
    input logic alloc_valid_i,
    input logic alloc_footer_i,
    input logic data_end_i,
    input sb_units_t data_units_i,
    input logic footer_end_i,

    // Zero fills
    output logic      [SbContexts-1:0] zero_pending_o,
    output sb_units_t [SbContexts-1:0] zero_from_o,
    input  logic                       zero_take_i,
    input  ctx_t                       zero_ctx_i,

    // Die-pages done by the footer writer
    input logic                   done_valid_i,
    input logic                   done_footer_i,
    input ctx_t                   done_ctx_i,
    input logic [SbContexts-1:0] writes_idle_i,

    // Context fields
    output logic          [SbContexts-1:0] footer_ready_o,
    output seq_t          [SbContexts-1:0] close_seq_o,
    output sb_header_t    [SbContexts-1:0] header_o,
    output footer_units_t [SbContexts-1:0] footer_units_o,

    // Close
    output logic   close_valid_o,
    output sb_id_t close_sb_o,
    output seq_t   close_seq_out_o,
    input  logic   close_ready_i
);

  `include "hsw_assert.svh"

  localparam int unsigned DiePageCountWidth = PageWidth + DieWidth + 1;

  typedef logic [DiePageCountWidth-1:0] dp_count_t;

  logic          [SbContexts-1:0] valid_q;
  logic          [SbContexts-1:0] data_end_q;
  logic          [SbContexts-1:0] footer_end_q;
  logic          [SbContexts-1:0] ready_q;
  logic          [SbContexts-1:0] zero_pending_q;
  sb_units_t     [SbContexts-1:0] zero_from_q;
  sb_id_t        [SbContexts-1:0] sb_q;
  dp_count_t     [SbContexts-1:0] data_out_q;
  dp_count_t     [SbContexts-1:0] footer_out_q;
  seq_t          [SbContexts-1:0] close_seq_q;
  sb_header_t    [SbContexts-1:0] header_q;
  footer_units_t [SbContexts-1:0] footer_units_q;
  sb_id_t                         prev_q;

  // Lowest free context
  ctx_t free_ctx;

  always_comb begin
    free_ctx = '0;
    for (int k = SbContexts - 1; k >= 0; k--) begin
      if (!valid_q[k]) free_ctx = ctx_t'(k);
    end
  end

  assign ctx_free_o    = valid_q != '1;
  assign install_ctx_o = free_ctx;

  // Footer release and close conditions
  logic [SbContexts-1:0] release_now;
  logic [SbContexts-1:0] closable;

  for (genvar k = 0; k < SbContexts; k++) begin : g_cond
    assign release_now[k] = valid_q[k] && data_end_q[k] && !ready_q[k] && (data_out_q[k] == '0) &&
                            writes_idle_i[k];
    assign closable[k] = valid_q[k] && ready_q[k] && footer_end_q[k] && (footer_out_q[k] == '0);
  end

  // One close at a time, held until taken
  logic close_pending_q;
  ctx_t close_ctx_q;
  ctx_t close_pick;
  logic close_start;

  always_comb begin
    close_pick = '0;
    for (int k = SbContexts - 1; k >= 0; k--) begin
      if (closable[k]) close_pick = ctx_t'(k);
    end
  end

  assign close_start = !close_pending_q && (closable != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      close_pending_q <= 1'b0;
      close_ctx_q     <= '0;
    end else if (close_start) begin
      close_pending_q <= 1'b1;
      close_ctx_q     <= close_pick;
    end else if (close_ready_i) begin
      close_pending_q <= 1'b0;
    end
  end

  assign close_valid_o   = close_pending_q;
  assign close_sb_o      = sb_q[close_ctx_q];
  assign close_seq_out_o = close_seq_q[close_ctx_q];

  // Context state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      data_end_q   <= '0;
      footer_end_q <= '0;
      ready_q      <= '0;
      zero_pending_q <= '0;
      data_out_q   <= '0;
      footer_out_q <= '0;
      prev_q       <= SbNone;
    end else begin
      for (int k = 0; k < SbContexts; k++) begin
        logic walk_here;
        logic done_here;
        walk_here = walk_ctx_i == ctx_t'(k);
        done_here = done_valid_i && (done_ctx_i == ctx_t'(k));
        data_out_q[k] <= data_out_q[k] + dp_count_t'(walk_here && alloc_valid_i && !alloc_footer_i) +
                         dp_count_t'(walk_here && data_end_i) - dp_count_t'(done_here && !done_footer_i);
        footer_out_q[k] <= footer_out_q[k] + dp_count_t'(walk_here && alloc_valid_i && alloc_footer_i) -
                           dp_count_t'(done_here && done_footer_i);
        if (walk_here && data_end_i) begin
          data_end_q[k]     <= 1'b1;
          zero_pending_q[k] <= 1'b1;
        end
        if (zero_take_i && (zero_ctx_i == ctx_t'(k))) zero_pending_q[k] <= 1'b0;
        if (walk_here && footer_end_i) footer_end_q[k] <= 1'b1;
        if (release_now[k]) ready_q[k] <= 1'b1;
      end
      if (close_pending_q && close_ready_i) valid_q[close_ctx_q] <= 1'b0;
      if (install_valid_i) begin
        valid_q[free_ctx]      <= 1'b1;
        data_end_q[free_ctx]   <= 1'b0;
        footer_end_q[free_ctx] <= 1'b0;
        ready_q[free_ctx]      <= 1'b0;
        zero_pending_q[free_ctx] <= 1'b0;
        data_out_q[free_ctx]   <= '0;
        footer_out_q[free_ctx] <= '0;
      end
      // The link is kept while the block is not ready, because the write points keep their superblocks through
      // format, rebuild and a cleared enable, and a forgotten link would cut the stream's chain for rebuild.
      if (install_valid_i) prev_q <= install_sb_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < SbContexts; k++) begin
      if (release_now[k]) close_seq_q[k] <= seq_cur_i;
      if ((walk_ctx_i == ctx_t'(k)) && data_end_i) zero_from_q[k] <= data_units_i;
    end
    if (install_valid_i) begin
      sb_q[free_ctx]                 <= install_sb_i;
      header_q[free_ctx].zero        <= '0;
      header_q[free_ctx].erase_count <= install_erase_i;
      header_q[free_ctx].prev_sb     <= prev_q;
      header_q[free_ctx].open_seq    <= install_open_seq_i;
      footer_units_q[free_ctx]       <= install_footer_i;
    end
  end

  assign footer_ready_o = ready_q;
  assign close_seq_o    = close_seq_q;
  assign header_o       = header_q;
  assign footer_units_o = footer_units_q;
  assign zero_pending_o = zero_pending_q;
  assign zero_from_o    = zero_from_q;

  // Checks
  `HSW_ASSERT(InstallRoom, install_valid_i |-> ctx_free_o)
  `HSW_ASSERT(WalkContextLive, (alloc_valid_i || data_end_i || footer_end_i) |-> valid_q[walk_ctx_i])
  `HSW_ASSERT(DataBeforeFooter, alloc_valid_i && !alloc_footer_i |-> !data_end_q[walk_ctx_i])
  `HSW_ASSERT(FooterAfterData, alloc_valid_i && alloc_footer_i |-> data_end_q[walk_ctx_i])
  `HSW_ASSERT(DoneContextLive, done_valid_i |-> valid_q[done_ctx_i])
  `HSW_ASSERT(DataDoneCounted, done_valid_i && !done_footer_i |-> data_out_q[done_ctx_i] != '0)
  `HSW_ASSERT(FooterDoneReleased,
              done_valid_i && done_footer_i |-> ready_q[done_ctx_i] && (footer_out_q[done_ctx_i] != '0))
  `HSW_ASSERT(ZeroTakePending, zero_take_i |-> zero_pending_q[zero_ctx_i])
  `HSW_ASSERT(CloseHandshake, close_valid_o && !close_ready_i |=> close_valid_o && $stable(close_sb_o))
  `HSW_ASSERT_KNOWN(InstallValidKnown, install_valid_i)

endmodule
