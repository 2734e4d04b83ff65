// GC read allocation
//
// Each die-page group from the scanner takes a read id, and each of its valid units a GC buffer and a relocation
// slot, one unit per cycle. Once every unit has both, the die-page read goes out. When the pool runs dry and the
// buffers that will come back cannot cover the rest of the group, because landed relocations hold the others in
// partly filled die-pages, the units taken so far are read at once under a fresh read id and the group goes on. The
// read table and the unit RAM keep, by read id, what the returning beats need: the victim slot, the source address
// and each unit's buffer and relocation slot.
module hsw_gc_alloc
  import hsw_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic   [                               8:0] gc_buf_count_i,
    input  logic   [          $clog2(DiePageUnits)+1:0] open_units_i,
    input  sb_id_t [                               1:0] slot_sb_i,
    // Die-page groups from the scanner
    input  logic                                        group_valid_i,
    output logic                                        group_ready_o,
    input  logic                                        group_marker_i,
    input  logic                                        group_slot_i,
    input  logic   [                     PageWidth-1:0] group_page_i,
    input  die_t                                        group_die_i,
    input  logic   [                  DiePageUnits-1:0] group_mask_i,
    // GC reads
    output logic                                        gcr_valid_o,
    input  logic                                        gcr_ready_i,
    output gc_read_req_t                                gcr_o,
    // Allocation events
    output logic                                        unit_fire_o,
    output logic                                        issue_o,
    output logic                                        alloc_slot_o,
    output logic   [                  RelocIdWidth-1:0] reloc_next_o,
    output logic   [                 GcBufIdxWidth-1:0] buf_next_o,
    output logic                                        buf_wait_o,
    // Unit lookup by returning beat, data one cycle later
    input  logic                                        beat_valid_i,
    input  logic   [                 GcReadIdWidth-1:0] beat_id_i,
    input  logic   [         $clog2(DiePageUnits)-1:0] beat_unit_i,
    output logic   [                  RelocIdWidth-1:0] unit_reloc_o,
    output logic   [                 GcBufIdxWidth-1:0] unit_buf_idx_o,
    // Read table lookup and release
    input  logic   [                 GcReadIdWidth-1:0] info_id_i,
    output logic                                        info_slot_o,
    output die_t                                        info_die_o,
    output logic   [                     PageWidth-1:0] info_page_o,
    output sb_id_t                                      info_sb_o,
    input  logic                                        release_valid_i,
    input  logic   [                 GcReadIdWidth-1:0] release_id_i,
    // Buffers and relocation slots given back
    input  logic                                        buf_push_i,
    input  logic   [                 GcBufIdxWidth-1:0] buf_push_idx_i,
    input  logic                                        reloc_push_i,
    input  logic   [                  RelocIdWidth-1:0] reloc_push_id_i
);

  `include "hsw_assert.svh"

  localparam int unsigned UnitIdxWidth = $clog2(DiePageUnits);
  localparam int unsigned BufPoolDepth = 512;

  typedef logic [GcBufIdxWidth-1:0] buf_idx_t;
  typedef logic [RelocIdWidth-1:0] reloc_id_t;
  typedef logic [GcReadIdWidth-1:0] gc_id_t;

  typedef struct packed {
    reloc_id_t reloc;
    buf_idx_t  buf_idx;
  } unit_entry_t;

  typedef struct packed {
    logic                 slot;
    die_t                 die;
    logic [PageWidth-1:0] page;
    sb_id_t               sb;
  } read_info_t;

  // Buffer and relocation slot pools. Indices never used since reset come from a counter, so the pool follows
  // the buffer count register without a fill pass.
  logic buf_pop_valid;
  logic buf_pop;
  buf_idx_t buf_pop_idx;
  logic buf_push_ready;
  logic [GcBufIdxWidth:0] buf_pool_count;
  logic [GcBufIdxWidth:0] buf_fresh_q;
  logic buf_available;
  buf_idx_t buf_next;

  hsw_fifo #(
      .Width(GcBufIdxWidth),
      .Depth(BufPoolDepth)
  ) u_buf_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(buf_push_i),
      .push_ready_o(buf_push_ready),
      .push_data_i (buf_push_idx_i),
      .pop_valid_o (buf_pop_valid),
      .pop_ready_i (buf_pop),
      .pop_data_o  (buf_pop_idx),
      .count_o     (buf_pool_count)
  );

  assign buf_available = buf_pop_valid || (buf_fresh_q < (GcBufIdxWidth + 1)'(gc_buf_count_i));
  assign buf_next = buf_pop_valid ? buf_pop_idx : buf_idx_t'(buf_fresh_q);

  logic reloc_pop_valid;
  logic reloc_pop;
  reloc_id_t reloc_pop_id;
  logic reloc_push_ready;
  logic [RelocIdWidth:0] reloc_pool_count;
  logic [RelocIdWidth:0] reloc_fresh_q;
  logic reloc_available;
  reloc_id_t reloc_next;

  hsw_fifo #(
      .Width(RelocIdWidth),
      .Depth(RelocSlots)
  ) u_reloc_pool (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(reloc_push_i),
      .push_ready_o(reloc_push_ready),
      .push_data_i (reloc_push_id_i),
      .pop_valid_o (reloc_pop_valid),
      .pop_ready_i (reloc_pop),
      .pop_data_o  (reloc_pop_id),
      .count_o     (reloc_pool_count)
  );

  assign reloc_available = reloc_pop_valid || (reloc_fresh_q < (RelocIdWidth + 1)'(RelocSlots));
  assign reloc_next = reloc_pop_valid ? reloc_pop_id : reloc_id_t'(reloc_fresh_q);

  // Read ids
  logic [GcReadSlots-1:0] gc_id_busy_q;
  logic gc_id_available;
  gc_id_t gc_id_free;

  always_comb begin
    gc_id_free = '0;
    for (int i = GcReadSlots - 1; i >= 0; i--) begin
      if (!gc_id_busy_q[i]) gc_id_free = gc_id_t'(i);
    end
  end
  assign gc_id_available = !(&gc_id_busy_q);

  // Allocation, one unit per cycle
  logic alloc_active_q;
  logic alloc_slot_q;
  gc_id_t alloc_gc_id_q;
  die_t alloc_die_q;
  logic [PageWidth-1:0] alloc_page_q;
  logic [DiePageUnits-1:0] alloc_left_q;
  logic [DiePageUnits-1:0] alloc_taken_q;
  logic [UnitIdxWidth:0] alloc_taken_count_q;
  logic [UnitIdxWidth:0] alloc_rest_q;
  logic split_needed_q;
  logic alloc_split;
  logic read_issue;
  logic [DiePageUnits-1:0][GcBufIdxWidth-1:0] alloc_buf_q;
  logic [UnitIdxWidth-1:0] alloc_unit;
  logic alloc_start;
  logic alloc_unit_fire;
  logic alloc_issue;

  logic gcr_valid_q;
  gc_read_req_t gcr_q;

  always_comb begin
    alloc_unit = '0;
    for (int u = DiePageUnits - 1; u >= 0; u--) begin
      if (alloc_left_q[u]) alloc_unit = UnitIdxWidth'(u);
    end
  end

  logic [UnitIdxWidth:0] group_units;

  always_comb begin
    group_units = '0;
    for (int u = 0; u < DiePageUnits; u++) begin
      group_units = group_units + (UnitIdxWidth + 1)'(group_mask_i[u]);
    end
  end

  assign group_ready_o = !alloc_active_q && (group_marker_i || gc_id_available);
  assign alloc_start = group_valid_i && group_ready_o && !group_marker_i;
  assign alloc_unit_fire = alloc_active_q && (alloc_left_q != '0) && buf_available && reloc_available;
  assign alloc_issue = alloc_active_q && (alloc_left_q == '0) && (!gcr_valid_q || gcr_ready_i);

  // Split read. The units of the group not yet read, beside the open die-pages' buffers, exceed the pool. A slot
  // shortage never splits, because every relocation slot in use comes back once its CAS is answered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_needed_q <= 1'b0;
    end else begin
      split_needed_q <= (GcBufIdxWidth + 1)'(alloc_rest_q) + (GcBufIdxWidth + 1)'(open_units_i) >
          (GcBufIdxWidth + 1)'(gc_buf_count_i);
    end
  end

  assign alloc_split = alloc_active_q && (alloc_left_q != '0) && (alloc_taken_q != '0) && !buf_available &&
      split_needed_q && gc_id_available && (!gcr_valid_q || gcr_ready_i);
  assign read_issue = alloc_issue || alloc_split;
  assign buf_pop = alloc_unit_fire && buf_pop_valid;
  assign reloc_pop = alloc_unit_fire && reloc_pop_valid;

  read_info_t [GcReadSlots-1:0] read_info_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_active_q      <= 1'b0;
      alloc_left_q        <= '0;
      alloc_taken_q       <= '0;
      alloc_taken_count_q <= '0;
      alloc_rest_q        <= '0;
      buf_fresh_q         <= '0;
      reloc_fresh_q       <= '0;
    end else begin
      if (alloc_start) begin
        alloc_active_q      <= 1'b1;
        alloc_left_q        <= group_mask_i;
        alloc_taken_q       <= '0;
        alloc_taken_count_q <= '0;
        alloc_rest_q        <= group_units;
      end else if (alloc_issue) begin
        alloc_active_q <= 1'b0;
      end else if (alloc_split) begin
        alloc_taken_q       <= '0;
        alloc_taken_count_q <= '0;
        alloc_rest_q        <= alloc_rest_q - alloc_taken_count_q;
      end
      if (alloc_unit_fire) begin
        alloc_left_q[alloc_unit]  <= 1'b0;
        alloc_taken_q[alloc_unit] <= 1'b1;
        alloc_taken_count_q       <= alloc_taken_count_q + 1'b1;
        if (!buf_pop_valid) buf_fresh_q <= buf_fresh_q + 1'b1;
        if (!reloc_pop_valid) reloc_fresh_q <= reloc_fresh_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_start) begin
      alloc_slot_q <= group_slot_i;
      alloc_gc_id_q <= gc_id_free;
      alloc_die_q <= group_die_i;
      alloc_page_q <= group_page_i;
      read_info_q[gc_id_free] <= '{
          slot: group_slot_i,
          die: group_die_i,
          page: group_page_i,
          sb: slot_sb_i[group_slot_i]
      };
    end
    if (alloc_split) begin
      alloc_gc_id_q <= gc_id_free;
      read_info_q[gc_id_free] <= '{
          slot: alloc_slot_q,
          die: alloc_die_q,
          page: alloc_page_q,
          sb: slot_sb_i[alloc_slot_q]
      };
    end
    if (alloc_unit_fire) alloc_buf_q[alloc_unit] <= buf_next;
  end

  assign unit_fire_o  = alloc_unit_fire;
  assign issue_o      = read_issue;
  assign alloc_slot_o = alloc_slot_q;
  assign reloc_next_o = reloc_next;
  assign buf_next_o   = buf_next;
  assign buf_wait_o   = alloc_active_q && (alloc_left_q != '0) && (alloc_taken_q == '0) && !buf_available;

  // Per-unit buffer and relocation slot, by read id and unit
  unit_entry_t unit_rdata;

  hsw_ram_1r1w #(
      .Depth(GcReadSlots * DiePageUnits),
      .Width($bits(unit_entry_t))
  ) u_unit_ram (
      .clk_i    (clk_i),
      .rd_req_i (beat_valid_i),
      .rd_addr_i({beat_id_i, beat_unit_i}),
      .rd_data_o(unit_rdata),
      .wr_req_i (alloc_unit_fire),
      .wr_addr_i({alloc_gc_id_q, alloc_unit}),
      .wr_data_i(unit_entry_t'{reloc: reloc_next, buf_idx: buf_next})
  );

  assign unit_reloc_o   = unit_rdata.reloc;
  assign unit_buf_idx_o = unit_rdata.buf_idx;

  // Read table lookup
  read_info_t info;

  assign info        = read_info_q[info_id_i];
  assign info_slot_o = info.slot;
  assign info_die_o  = info.die;
  assign info_page_o = info.page;
  assign info_sb_o   = info.sb;

  // Read-id release on the last beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gc_id_busy_q <= '0;
    end else begin
      if (release_valid_i) gc_id_busy_q[release_id_i] <= 1'b0;
      if (alloc_start || alloc_split) gc_id_busy_q[gc_id_free] <= 1'b1;
    end
  end

  // Read request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gcr_valid_q <= 1'b0;
    end else if (read_issue) begin
      gcr_valid_q <= 1'b1;
    end else if (gcr_ready_i) begin
      gcr_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      gcr_q.die       <= alloc_die_q;
      gcr_q.block     <= slot_sb_i[alloc_slot_q];
      gcr_q.page      <= alloc_page_q;
      gcr_q.unit_mask <= alloc_taken_q;
      gcr_q.buf_idx   <= alloc_buf_q;
      gcr_q.gc_id     <= alloc_gc_id_q;
    end
  end

  assign gcr_valid_o = gcr_valid_q;
  assign gcr_o = gcr_q;

  logic unused_signals;
  assign unused_signals = ^{buf_pool_count, reloc_pool_count};

  // Checks
  `HSW_ASSERT(BufPoolNoOverflow, buf_push_i |-> buf_push_ready)
  `HSW_ASSERT(RelocPoolNoOverflow, reloc_push_i |-> reloc_push_ready)
  `HSW_ASSERT(BeatForBusyRead, beat_valid_i |-> gc_id_busy_q[beat_id_i])
  `HSW_ASSERT(ReleaseOfBusyRead, release_valid_i |-> gc_id_busy_q[release_id_i])
  `HSW_ASSERT(RestCoversGroup, alloc_active_q |->
      alloc_rest_q == (UnitIdxWidth + 1)'($countones(alloc_left_q) + $countones(alloc_taken_q)))
  `HSW_ASSERT(TakenCount, alloc_taken_count_q == (UnitIdxWidth + 1)'($countones(alloc_taken_q)))
  `HSW_ASSERT_HANDSHAKE(GcReadHandshake, gcr_valid_o, gcr_ready_i, gcr_o)

endmodule
