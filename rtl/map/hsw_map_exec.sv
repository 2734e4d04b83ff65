// Back half of the map cache pipeline: data read, execute and write stages over the way banks
//
// An op that leaves the lookup stage reads its line from its way's bank, executes on its entry a cycle later, and
// writes the merged line back in the write stage, where EXCHANGE and a landed CAS take their stream's slot. A line
// written by the op just ahead is patched into the two stages behind it, so back-to-back ops on one line see each
// other's result.
module hsw_map_exec
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input map_stamp_t cycle_i,

    // Op leaving the lookup stage
    input logic          issue_i,
    input logic          [MapCacheWays-1:0] read_ways_i,
    input map_slot_e     issue_slot_i,
    input map_cache_op_t issue_op_i,
    input map_way_t      issue_way_i,
    input logic          issue_hit_i,
    input map_stamp_t    issue_stamp_i,
    input logic          issue_evict_i,
    input map_wb_id_t    issue_wb_i,
    input map_fill_id_t  issue_fid_i,

    // Ways of the lookup stage's set that a later stage is working on
    output logic [MapCacheWays-1:0] busy_ways_o,
    output logic                    conflict_o,

    // Fill data for an install, and the fill buffer's release
    input  map_line_t    fill_rdata_i,
    output logic         fill_release_o,
    output map_fill_id_t fill_release_fid_o,

    // Line leaving by eviction, read in the data read stage
    output logic       evict_valid_o,
    output map_wb_id_t evict_wb_o,
    output map_line_t  evict_line_o,

    // Write stage: line state and the clean's copy
    output logic       mark_dirty_o,
    output logic       mark_clean_o,
    output map_set_t   mark_set_o,
    output map_way_t   mark_way_o,
    output map_wb_id_t clean_wb_o,
    output map_line_t  clean_line_o,

    input ppa_t [NumStreams-1:0] slot_ppa_i,

    output logic          done_valid_o,
    output map_cache_op_t done_op_o,
    output logic          done_landed_o,
    output ppa_t          done_old_o,
    output ppa_t          done_new_o
);

  `include "hsw_assert.svh"

  logic s4_valid_q;
  map_slot_e s4_slot_q;
  map_cache_op_t s4_op_q;
  map_way_t s4_way_q;
  logic s4_hit_q;
  map_stamp_t s4_stamp_q;
  logic s4_evict_q;
  map_wb_id_t s4_wb_q;
  map_fill_id_t s4_fid_q;

  logic s5_valid_q;
  map_slot_e s5_slot_q;
  map_cache_op_t s5_op_q;
  map_way_t s5_way_q;
  logic s5_hit_q;
  map_stamp_t s5_stamp_q;
  map_line_t s5_line_q;
  map_wb_id_t s5_wb_q;

  logic s6_valid_q;
  map_slot_e s6_slot_q;
  map_cache_op_t s6_op_q;
  map_way_t s6_way_q;
  logic s6_hit_q;
  map_stamp_t s6_stamp_q;
  map_line_t s6_line_q;
  ppa_t s6_old_q;
  logic s6_landed_q;
  logic s6_write_q;
  map_wb_id_t s6_wb_q;

  map_set_t issue_set;
  map_set_t s4_set;
  map_set_t s5_set;
  map_set_t s6_set;
  assign issue_set = lba_set(issue_op_i.lba);
  assign s4_set = lba_set(s4_op_q.lba);
  assign s5_set = lba_set(s5_op_q.lba);
  assign s6_set = lba_set(s6_op_q.lba);

  always_comb begin
    busy_ways_o = '0;
    if (s4_valid_q && s4_set == issue_set) busy_ways_o[s4_way_q] = 1'b1;
    if (s5_valid_q && s5_set == issue_set) busy_ways_o[s5_way_q] = 1'b1;
    if (s6_valid_q && s6_set == issue_set) busy_ways_o[s6_way_q] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Data banks and write buffers

  map_line_t s6_merged;
  ppa_t s6_new;
  map_line_t s4_raw_line;
  logic s5_may_write;

  hsw_map_banks u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .read_ways_i  (read_ways_i),
      .read_set_i   (issue_set),
      .lookup_way_i (s4_way_q),
      .lookup_set_i (s4_set),
      .lookup_line_o(s4_raw_line),
      .write_i      (s6_valid_q && s6_write_q),
      .write_way_i  (s6_way_q),
      .write_set_i  (s6_set),
      .write_line_i (s6_merged),
      .probe_i      (s5_valid_q && s5_may_write),
      .probe_way_i  (s5_way_q),
      .probe_set_i  (s5_set),
      .conflict_o   (conflict_o)
  );

  // ---------------------------------------------------------------------------
  // Data read stage

  logic s6_patches_s4;
  logic s6_patches_s5;
  map_line_t s4_line;

  assign s6_patches_s4 = s6_valid_q && s6_write_q && s6_way_q == s4_way_q && s6_set == s4_set;
  assign s6_patches_s5 = s6_valid_q && s6_write_q && s6_way_q == s5_way_q && s6_set == s5_set;

  always_comb begin
    if (s4_slot_q == SlotInstall) begin
      s4_line = fill_rdata_i;
    end else if (s6_patches_s4) begin
      s4_line = s6_merged;
    end else begin
      s4_line = s4_raw_line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
      s4_slot_q  <= SlotIssue;
      s4_op_q    <= '0;
      s4_way_q   <= '0;
      s4_hit_q   <= 1'b0;
      s4_stamp_q <= '0;
      s4_evict_q <= 1'b0;
      s4_wb_q    <= '0;
      s4_fid_q   <= '0;
    end else begin
      s4_valid_q <= issue_i;
      if (issue_i) begin
        s4_slot_q  <= issue_slot_i;
        s4_op_q    <= issue_op_i;
        s4_way_q   <= issue_way_i;
        s4_hit_q   <= issue_hit_i;
        s4_stamp_q <= issue_stamp_i;
        s4_evict_q <= issue_evict_i;
        s4_wb_q    <= issue_wb_i;
        s4_fid_q   <= issue_fid_i;
      end
    end
  end

  assign fill_release_o     = s4_valid_q && s4_slot_q == SlotInstall;
  assign fill_release_fid_o = s4_fid_q;
  assign evict_valid_o      = s4_valid_q && s4_evict_q;
  assign evict_wb_o         = s4_wb_q;
  assign evict_line_o       = s4_raw_line;

  // ---------------------------------------------------------------------------
  // Execute stage

  map_line_t s5_line;
  ppa_t s5_old;
  logic s5_landed;
  logic s5_write;
  logic s5_conditional;

  assign s5_line = (s5_slot_q != SlotInstall && s6_patches_s5) ? s6_merged : s5_line_q;

  // The old entry is picked from the registered lines and only the one entry the write stage changes is bypassed,
  // to keep the slot select and the line merge of stage 6 out of the CAS compare. This is s5_line at the entry.
  logic [MapEntryIdxWidth-1:0] s5_entry;
  logic s6_writes_s5_entry;
  assign s5_entry = s5_op_q.lba[MapEntryIdxWidth-1:0];
  assign s6_writes_s5_entry = s6_slot_q inside {SlotIssue, SlotReplay} && s6_write_q &&
                              s6_op_q.lba[MapEntryIdxWidth-1:0] == s5_entry;

  always_comb begin
    if (s5_slot_q != SlotInstall && s6_patches_s5) begin
      s5_old = s6_writes_s5_entry ? s6_new : s6_line_q[s5_entry];
    end else begin
      s5_old = s5_line_q[s5_entry];
    end
  end
  assign s5_conditional = s5_op_q.op inside {MapCas, MapCasUncorrectable};

  always_comb begin
    s5_landed = 1'b1;
    if (s5_conditional) s5_landed = (s5_old == s5_op_q.expect_ppa) && !s5_op_q.trim_hit;
    if (s5_slot_q == SlotInstall) begin
      s5_write = 1'b1;
    end else begin
      unique case (s5_op_q.op)
        MapExchange, MapSet:         s5_write = 1'b1;
        MapCas, MapCasUncorrectable: s5_write = s5_landed;
        MapUnmap:                    s5_write = s5_old != PpaUnmapped;
        default:                     s5_write = 1'b0;
      endcase
    end
  end

  // A write by the op now in stage 5 may find its bank's buffer holding another line; the front is then held next
  // cycle so the buffer can drain into the RAM without meeting a read
  assign s5_may_write = s5_slot_q == SlotInstall ||
                        (s5_slot_q != SlotClean &&
                         s5_op_q.op inside {MapExchange, MapCas, MapCasUncorrectable, MapUnmap, MapSet});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q  <= 1'b0;
      s5_slot_q   <= SlotIssue;
      s5_op_q     <= '0;
      s5_way_q    <= '0;
      s5_hit_q    <= 1'b0;
      s5_stamp_q  <= '0;
      s5_wb_q     <= '0;
      s6_valid_q  <= 1'b0;
      s6_slot_q   <= SlotIssue;
      s6_op_q     <= '0;
      s6_way_q    <= '0;
      s6_hit_q    <= 1'b0;
      s6_stamp_q  <= '0;
      s6_old_q    <= '0;
      s6_landed_q <= 1'b0;
      s6_write_q  <= 1'b0;
      s6_wb_q     <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
      if (s4_valid_q) begin
        s5_slot_q  <= s4_slot_q;
        s5_op_q    <= s4_op_q;
        s5_way_q   <= s4_way_q;
        s5_hit_q   <= s4_hit_q;
        s5_stamp_q <= s4_stamp_q;
        s5_wb_q    <= s4_wb_q;
      end
      if (s5_valid_q) begin
        s6_slot_q   <= s5_slot_q;
        s6_op_q     <= s5_op_q;
        s6_way_q    <= s5_way_q;
        s6_hit_q    <= s5_hit_q;
        s6_stamp_q  <= s5_stamp_q;
        s6_old_q    <= s5_old;
        s6_landed_q <= s5_landed;
        s6_write_q  <= s5_write;
        s6_wb_q     <= s5_wb_q;
      end else begin
        s6_write_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_valid_q) s5_line_q <= s4_line;
    if (s5_valid_q) s6_line_q <= s5_line;
  end

  // ---------------------------------------------------------------------------
  // Write stage

  always_comb begin
    unique case (s6_op_q.op)
      MapExchange, MapCas: s6_new = slot_ppa_i[s6_op_q.stream];
      MapCasUncorrectable: s6_new = PpaUncorrectable;
      MapUnmap:            s6_new = PpaUnmapped;
      MapSet:              s6_new = s6_op_q.expect_ppa;
      default:             s6_new = s6_old_q;
    endcase
    s6_merged = s6_line_q;
    if (s6_slot_q inside {SlotIssue, SlotReplay} && s6_write_q) begin
      s6_merged[s6_op_q.lba[MapEntryIdxWidth-1:0]] = s6_new;
    end
  end

  assign mark_dirty_o = s6_valid_q && s6_write_q && s6_slot_q inside {SlotIssue, SlotReplay};
  assign mark_clean_o = s6_valid_q && s6_slot_q == SlotClean;
  assign mark_set_o   = s6_set;
  assign mark_way_o   = s6_way_q;
  assign clean_wb_o   = s6_wb_q;
  assign clean_line_o = s6_line_q;

  assign done_valid_o  = s6_valid_q && s6_slot_q inside {SlotIssue, SlotReplay};
  assign done_op_o     = s6_op_q;
  assign done_landed_o = s6_landed_q;
  assign done_old_o    = s6_old_q;
  assign done_new_o    = s6_write_q ? s6_new : s6_old_q;

  `HSW_ASSERT(
      HitLatency,
      s6_valid_q && s6_hit_q |-> 32'(map_stamp_t'(cycle_i - s6_stamp_q)) <= MapHitLatencyMax)
  `HSW_ASSERT(OldEntryMatchesLine, s5_valid_q |-> s5_old == s5_line[s5_entry])
  `HSW_ASSERT(CleanNeverWrites, s6_valid_q && s6_slot_q == SlotClean |-> !s6_write_q)

endmodule
