// Static wear leveling
//
// We keep the highest and lowest erase count of the superblocks in use without ever reading the count table. The
// maximum only grows, so it follows the erase events. The minimum comes from a histogram of counts above it: every
// erase moves one superblock up a bin, and when the bottom bin empties the histogram shifts down and the minimum
// rises. When the spread passes the threshold we ask the victim selector to force the oldest closed superblock.
module hsw_wear
  import hsw_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  wear_cfg_t                       wear_cfg_i,
    input  logic                            format_i,
    input  logic                            erase_evt_valid_i,
    input  erase_evt_t                      erase_evt_i,
    input  logic                            add_i,
    input  logic                            hold_i,
    output logic                            wear_force_o,
    output logic       [WearCountWidth-1:0] count_min_o,
    output logic       [WearCountWidth-1:0] count_max_o
);

  `include "hsw_assert.svh"

  // One bin per count from the minimum up; a count past the top bin is held in it
  localparam int unsigned Bins = 64;
  localparam int unsigned BinIndexWidth = $clog2(Bins);
  localparam int unsigned BinWidth = SbIdWidth + 1;
  localparam int unsigned AnchorSbs = 2;

  typedef logic [WearCountWidth-1:0] count_t;
  typedef logic [BinIndexWidth-1:0] bin_index_t;
  typedef logic [BinWidth-1:0] bin_t;

  function automatic bin_index_t bin_of(count_t count, count_t base);
    count_t offset;
    offset = count - base;
    return (offset >= count_t'(Bins)) ? bin_index_t'(Bins - 1) : bin_index_t'(offset);
  endfunction

  // Event stage. The bins are found from the minimum of the cycle that applies the event, because a shift may
  // come between.
  logic evt_valid_q;
  logic evt_first_q;
  count_t evt_count_q;
  bin_index_t evt_new_bin;
  bin_index_t evt_old_bin;

  bin_t [Bins-1:0] bins_q;
  count_t min_q;
  count_t max_q;
  logic [BinWidth-1:0] total_q;

  // The anchor superblocks are erased by the checkpoint engine on its own schedule, never through the pool, so we
  // leave them out. Counted in, they would hold the minimum at zero and force victims without end.
  logic evt_anchor;

  assign evt_anchor = erase_evt_i.sb < sb_id_t'(AnchorSbs);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
    end else begin
      evt_valid_q <= erase_evt_valid_i && !evt_anchor && !format_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (erase_evt_valid_i) begin
      evt_first_q <= (erase_evt_i.count == '0) || add_i;
      evt_count_q <= erase_evt_i.count;
    end
  end

  // Histogram update, then a shift when the bottom bin is empty
  bin_t [Bins-1:0] bins_next;
  logic shift;

  // Rebuild adds superblocks in superblock order, not by count, so the minimum must not rise until it has added them
  // all. Otherwise a later, lower count lands in the top bin.
  assign shift = (bins_q[0] == '0) && (total_q != '0) && !hold_i;
  assign evt_new_bin = bin_of(evt_count_q, min_q);
  assign evt_old_bin = bin_of(evt_count_q - 1'b1, min_q);

  always_comb begin
    bin_t [Bins-1:0] updated;
    updated = bins_q;
    if (evt_valid_q) begin
      // A format event adds a superblock at count zero; an erase moves one up a bin
      // The top bin may hold counts beyond its own once the spread passes it, so it never goes below zero
      if (!evt_first_q && (evt_old_bin != evt_new_bin) && (updated[evt_old_bin] != '0)) begin
        updated[evt_old_bin] = updated[evt_old_bin] - 1'b1;
      end
      if (evt_first_q || (evt_old_bin != evt_new_bin)) begin
        updated[evt_new_bin] = updated[evt_new_bin] + 1'b1;
      end
    end
    bins_next = updated;
    if (shift) begin
      for (int b = 0; b < Bins - 1; b++) bins_next[b] = updated[b+1];
      bins_next[Bins-1] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bins_q  <= '0;
      min_q   <= '0;
      max_q   <= '0;
      total_q <= '0;
    end else if (format_i) begin
      bins_q  <= '0;
      min_q   <= '0;
      max_q   <= '0;
      total_q <= '0;
    end else begin
      bins_q <= bins_next;
      if (shift) min_q <= min_q + 1'b1;
      if (evt_valid_q && evt_first_q) total_q <= total_q + 1'b1;
      if (evt_valid_q && (evt_count_q > max_q)) max_q <= evt_count_q;
    end
  end

  // Spread against the threshold, registered
  count_t spread;
  logic   force_q;

  assign spread = max_q - min_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q <= 1'b0;
    end else begin
      force_q <= (wear_cfg_i.wear_spread != '0) && (spread > count_t'(wear_cfg_i.wear_spread));
    end
  end

  assign wear_force_o = force_q;
  assign count_min_o  = min_q;
  assign count_max_o  = max_q;

  logic unused_inputs;
  assign unused_inputs = ^{wear_cfg_i.refresh_reads, wear_cfg_i.force_gap};

  // Checks
  `HSW_ASSERT(MaxNotBelowMin, total_q != '0 |-> max_q >= min_q)
  `HSW_ASSERT(EraseMovesUp, evt_valid_q && !evt_first_q |-> evt_count_q > min_q)
  `HSW_ASSERT(
      BinNoUnderflow,
      evt_valid_q && !evt_first_q && (evt_old_bin != evt_new_bin) && (evt_old_bin != bin_index_t'(Bins - 1)) |-> bins_q[evt_old_bin] != '0)
  `HSW_ASSERT_KNOWN(EraseValidKnown, erase_evt_valid_i)

endmodule
