// Static wear leveling
//
// We keep the highest and lowest erase count of the superblocks in use without ever reading the count table. The
// maximum only grows, so it follows the erase events. The minimum comes from a histogram with one bin per count,
// indexed by the low six bits: every erase moves one superblock up a bin, and when the minimum's bin empties the
// minimum rises. When the spread passes the threshold we ask the victim selector to force the oldest closed superblock, and
// when a superblock that the system stream holds sits at the minimum we ask for checkpoints until it moves on.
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
    input  logic                            remove_i,
    input  logic                            hold_i,
    input  logic                            grant_take_i,
    input  stream_e                         grant_stream_i,
    input  logic                            grant_valid_i,
    input  sb_id_t                          grant_sb_i,
    input  erase_count_t                    grant_count_i,
    output logic                            wear_force_o,
    output logic                            ckpt_request_o,
    output logic       [WearCountWidth-1:0] count_min_o,
    output logic       [WearCountWidth-1:0] count_max_o
);

  `include "hsw_assert.svh"

  // One bin per count over a window of 64 from the minimum, indexed by the low bits of the count, so the window
  // wraps. A count past the window is held in the window's top bin.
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
    if ((count >= base) && (offset >= count_t'(Bins))) return base[BinIndexWidth-1:0] + bin_index_t'(Bins - 1);
    return count[BinIndexWidth-1:0];
  endfunction

  // Event stage. The top bin is found from the minimum of the cycle that applies the event, because the minimum may
  // rise between.
  logic evt_valid_q;
  logic evt_first_q;
  logic evt_remove_q;
  sb_id_t evt_sb_q;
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
      evt_remove_q <= remove_i;
      evt_sb_q    <= erase_evt_i.sb;
      evt_count_q <= erase_evt_i.count;
    end
  end

  // Histogram update, and the minimum climbs while its bin is empty
  bin_t [Bins-1:0] bins_next;
  logic climb;
  logic evt_lowers;

  // Rebuild adds superblocks in superblock order, not by count. The first one sets the minimum and a lower one later
  // moves it down, which needs no bin to move because the bins wrap. The minimum must not climb until every
  // superblock is added, since the bins below the last added count may still fill.
  assign evt_lowers = evt_valid_q && evt_first_q && !evt_remove_q && ((total_q == '0) || (evt_count_q < min_q));
  assign climb = (bins_q[min_q[BinIndexWidth-1:0]] == '0) && (total_q != '0) && !hold_i && !evt_lowers;
  assign evt_new_bin = evt_lowers ? evt_count_q[BinIndexWidth-1:0] : bin_of(evt_count_q, min_q);
  assign evt_old_bin = bin_of(evt_count_q - 1'b1, min_q);

  always_comb begin
    bin_t [Bins-1:0] updated;
    updated = bins_q;
    if (evt_valid_q) begin
      // A format event adds a superblock at count zero; an erase moves one up a bin
      // The top bin may hold counts beyond its own once the spread passes it, so it never goes below zero
      // An erase that left no good block takes its superblock out, and a format never adds it
      if (!evt_first_q && (evt_remove_q || (evt_old_bin != evt_new_bin)) && (updated[evt_old_bin] != '0)) begin
        updated[evt_old_bin] = updated[evt_old_bin] - 1'b1;
      end
      if (!evt_remove_q && (evt_first_q || (evt_old_bin != evt_new_bin))) begin
        updated[evt_new_bin] = updated[evt_new_bin] + 1'b1;
      end
    end
    bins_next = updated;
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
      if (evt_lowers) min_q <= evt_count_q;
      else if (climb) min_q <= min_q + 1'b1;
      if (evt_valid_q && evt_first_q && !evt_remove_q) total_q <= total_q + 1'b1;
      if (evt_valid_q && !evt_first_q && evt_remove_q && (total_q != '0)) total_q <= total_q - 1'b1;
      if (evt_valid_q && !evt_remove_q && (evt_count_q > max_q)) max_q <= evt_count_q;
    end
  end

  // Spread against the threshold
  count_t spread;
  logic   spread_over;

  assign spread      = max_q - min_q;
  assign spread_over = (wear_cfg_i.wear_spread != '0) && (spread > count_t'(wear_cfg_i.wear_spread));

  // System stream. It holds its open and pre-opened superblocks from one checkpoint to the next, and its closed ones
  // until a checkpoint releases them, where no forced victim reaches any of them. We keep the superblock and erase
  // count of its last four grants and drop an entry when its superblock is erased. While one sits at the minimum and
  // the spread is over the threshold, every round asks for a checkpoint, which fills the open superblock and releases
  // the closed ones.
  localparam int unsigned SysHeld = 4;

  logic grant_sys_q;
  logic grant_host_q;
  logic [SysHeld-1:0] sys_valid_q;
  sb_id_t [SysHeld-1:0] sys_sb_q;
  count_t [SysHeld-1:0] sys_count_q;
  logic sys_grant;
  logic sys_at_min;

  assign sys_grant = grant_valid_i && grant_sys_q;

  // An erase of a held superblock is its release
  logic [SysHeld-1:0] sys_kept;

  always_comb begin
    for (int i = 0; i < SysHeld; i++) begin
      sys_kept[i] = sys_valid_q[i] && !(evt_valid_q && !evt_first_q && (sys_sb_q[i] == evt_sb_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_sys_q  <= 1'b0;
      grant_host_q <= 1'b0;
      sys_valid_q  <= '0;
    end else if (format_i) begin
      grant_sys_q  <= 1'b0;
      grant_host_q <= 1'b0;
      sys_valid_q  <= '0;
    end else begin
      if (grant_take_i) begin
        grant_sys_q  <= grant_stream_i == StreamSys;
        grant_host_q <= grant_stream_i == StreamHost;
      end
      if (sys_grant) begin
        sys_valid_q <= {sys_kept[SysHeld-2:0], 1'b1};
      end else begin
        sys_valid_q <= sys_kept;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (sys_grant) begin
      sys_sb_q    <= {sys_sb_q[SysHeld-2:0], grant_sb_i};
      sys_count_q <= {sys_count_q[SysHeld-2:0], count_t'(grant_count_i)};
    end
  end

  always_comb begin
    sys_at_min = 1'b0;
    for (int i = 0; i < SysHeld; i++) begin
      if (sys_valid_q[i] && (sys_count_q[i] == min_q)) sys_at_min = 1'b1;
    end
  end

  // Stall: a superblock that a write point holds open never reaches the close-order list, so no forced victim can
  // lift the minimum while it sits there, and the system stream holds its superblocks from one checkpoint to the
  // next. A round is FORCE_GAP + 1 erases, enough for one forced victim, so in as many rounds as there are superblocks
  // every closed one could have been forced. When that many rounds pass with the spread over the threshold and the
  // minimum where it was, we ask for a checkpoint, which moves the system stream on, and count again.
  logic [ForceGapWidth-1:0] round_q;
  logic [BinWidth-1:0] stall_q;
  logic ckpt_request_q;
  logic erase_seen;
  logic round_end;

  assign erase_seen = evt_valid_q && !evt_first_q && !evt_remove_q;
  assign round_end  = erase_seen && (round_q >= wear_cfg_i.force_gap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_q        <= '0;
      stall_q        <= '0;
      ckpt_request_q <= 1'b0;
    end else begin
      ckpt_request_q <= 1'b0;
      if (format_i || climb || !spread_over || hold_i) begin
        round_q <= '0;
        stall_q <= '0;
      end else if (erase_seen) begin
        round_q <= round_end ? '0 : round_q + 1'b1;
        if (round_end && sys_at_min) begin
          stall_q        <= '0;
          ckpt_request_q <= 1'b1;
        end else if (round_end && (stall_q + 1'b1 >= total_q)) begin
          stall_q        <= '0;
          ckpt_request_q <= 1'b1;
        end else if (round_end) begin
          stall_q <= stall_q + 1'b1;
        end
      end
    end
  end

  // Pause. An erase that sets a new maximum while the spread is over the threshold widens it. With the host idle
  // nothing but forced victims and GC erases, and once the minimum sits where forcing cannot reach it (a free
  // superblock, which only a host grant takes, or an open one) every further forced victim only widens the spread,
  // without end with FORCE_GAP at 0. So such an erase stops forcing until the minimum rises, the spread is back within
  // the threshold or the host stream takes a new superblock.
  logic pause_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pause_q <= 1'b0;
    end else if (format_i || climb || !spread_over || (grant_valid_i && grant_host_q)) begin
      pause_q <= 1'b0;
    end else if (erase_seen && (evt_count_q > max_q)) begin
      pause_q <= 1'b1;
    end
  end

  // Force request, registered
  logic force_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_q <= 1'b0;
    end else begin
      force_q <= spread_over && !hold_i && !pause_q;
    end
  end

  assign wear_force_o   = force_q;
  assign ckpt_request_o = ckpt_request_q;
  assign count_min_o    = min_q;
  assign count_max_o    = max_q;

  logic unused_inputs;
  assign unused_inputs = ^{wear_cfg_i.refresh_reads};

  // Checks
  `HSW_ASSERT(MaxNotBelowMin, total_q != '0 |-> max_q >= min_q)
  `HSW_ASSERT(EraseMovesUp, evt_valid_q && !evt_first_q |-> evt_count_q > min_q)
  // Past a spread of 63 the top bin holds counts that the climbing minimum then reads as its own, so the bins are
  // only exact below that, as the minimum is
  `HSW_ASSERT(BinNoUnderflow,
              evt_valid_q && !evt_first_q && (evt_old_bin != evt_new_bin) &&
                  (evt_old_bin != min_q[BinIndexWidth-1:0] + bin_index_t'(Bins - 1)) &&
                  (spread < count_t'(Bins - 1)) |-> bins_q[evt_old_bin] != '0)
  `HSW_ASSERT(RequestOnlyOverSpread, ckpt_request_q |-> $past(spread_over))
  `HSW_ASSERT_KNOWN(EraseValidKnown, erase_evt_valid_i)

endmodule
