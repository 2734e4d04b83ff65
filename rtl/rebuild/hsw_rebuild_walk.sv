// Rebuild die walker
//
// We keep one system op in flight on every die in use and walk each die through the same list of superblocks, page
// by page, with spare-only reads. When a read ends, the caller's verdict either moves the die on, drops the rest of
// that superblock on the die, or asks for a data read of some units of the page, after which the page is read again
// from a given unit. Each superblock is read only on the planes that its bad-block row leaves good. Dies wait for
// each other only at the start of a superblock, until its row has come from DRAM.
module hsw_rebuild_walk
  import hsw_pkg::*;
  import hsw_rebuild_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Walk settings, held while busy
    input logic                                  start_i,
    input logic         [NumDies-1:0]            die_mask_i,
    input logic                                  identity_i,
    input logic         [SbIdWidth:0]            list_count_i,
    input sb_id_t       [ListSlots-1:0]          list_i,
    input logic         [PageWidth:0]            page_limit_i,
    input logic         [DiePageUnits-1:0]       unit_mask_i,
    input logic         [NumDies-1:0][NumPlanes-1:0] plane_mask_i,
    input logic         [NumDies-1:0]            data_hold_i,
    output logic                                 finished_o,

    // Bad-block row of the superblock the dies are at
    output logic                                 row_need_o,
    output sb_id_t                               row_sb_o,
    input  logic                                 row_valid_i,
    input  bad_mask_t                            row_i,

    // Ops out
    output logic       req_valid_o,
    input  logic       req_ready_i,
    output sysop_req_t req_o,

    // End of an op of this walker, with the caller's verdict
    input logic                      done_valid_i,
    input die_t                      done_die_i,
    input logic                      stop_i,
    input logic                      data_valid_i,
    input logic [DiePageUnits-1:0]   data_mask_i,
    input dram_addr_t                data_base_i,
    input logic [UnitIndexWidth:0]   resume_i,

    // Position of one die, for the caller's bookkeeping
    input  die_t                 query_die_i,
    output sb_id_t               query_sb_o,
    output logic [PageWidth-1:0] query_page_o
);

  `include "hsw_assert.svh"

  localparam int unsigned IndexWidth = SbIdWidth + 1;

  typedef logic [IndexWidth-1:0] index_t;

  logic [NumDies-1:0] active_q;
  logic [NumDies-1:0] inflight_q;
  logic [NumDies-1:0] was_data_q;
  logic [NumDies-1:0] data_pend_q;
  index_t [NumDies-1:0] index_q;
  logic [NumDies-1:0][PageWidth-1:0] page_q;
  logic [NumDies-1:0][UnitIndexWidth:0] resume_q;
  logic [NumDies-1:0][DiePageUnits-1:0] data_mask_q;
  dram_addr_t [NumDies-1:0] data_base_q;

  function automatic logic [DiePageUnits-1:0] units_of(logic [NumPlanes-1:0] planes);
    logic [DiePageUnits-1:0] units;
    for (int p = 0; p < NumPlanes; p++) units[p*UnitsPerPage+:UnitsPerPage] = {UnitsPerPage{planes[p]}};
    return units;
  endfunction

  function automatic logic [DiePageUnits-1:0] from_unit(logic [UnitIndexWidth:0] first);
    return (first >= (UnitIndexWidth + 1)'(DiePageUnits)) ? '0 : ('1 << first);
  endfunction

  // ---------------------------------------------------------------------------
  // Bad-block rows. A die takes a superblock only once its row is here, and the dies move to the next superblock
  // together once none is left on the current one. Reading a factory-bad block is an error at the die, so a plane
  // marked in the row is never read. The row of the next superblock is asked for while the dies read the current
  // one, so the DRAM read is hidden behind the flash reads.
  index_t    row_index_q;
  logic      row_loaded_q;
  bad_mask_t row_q;
  logic      next_loaded_q;
  bad_mask_t next_q;
  logic      row_asked_q;
  logic      asked_next_q;
  index_t    next_index;
  sb_id_t    ask_index;
  logic [NumDies-1:0] at_row;
  logic [NumDies-1:0] past_row;
  logic      row_next;
  logic      next_here;

  for (genvar d = 0; d < NumDies; d++) begin : g_at_row
    assign at_row[d] = (active_q[d] || inflight_q[d]) && (index_q[d] == row_index_q);
  end

  assign next_index = row_index_q + 1'b1;
  assign ask_index  = sb_id_t'(row_loaded_q ? next_index : row_index_q);
  assign past_row   = active_q & ~at_row;
  assign row_next   = row_loaded_q && (at_row == '0) && (past_row != '0);
  assign next_here  = next_loaded_q || (row_valid_i && asked_next_q);
  assign row_sb_o   = identity_i ? ask_index : list_i[ask_index[ListIndexWidth-1:0]];
  assign row_need_o = !row_asked_q && (active_q != '0) && !start_i &&
                      (!row_loaded_q || (!next_loaded_q && (next_index < list_count_i)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_index_q   <= '0;
      row_loaded_q  <= 1'b0;
      row_q         <= '0;
      next_loaded_q <= 1'b0;
      next_q        <= '0;
      row_asked_q   <= 1'b0;
      asked_next_q  <= 1'b0;
    end else if (start_i) begin
      row_index_q   <= '0;
      row_loaded_q  <= 1'b0;
      next_loaded_q <= 1'b0;
      row_asked_q   <= 1'b0;
      asked_next_q  <= 1'b0;
    end else begin
      if (row_need_o) begin
        row_asked_q  <= 1'b1;
        asked_next_q <= row_loaded_q;
      end
      if (row_valid_i) row_asked_q <= 1'b0;
      if (row_valid_i && !asked_next_q) begin
        row_loaded_q <= 1'b1;
        row_q        <= row_i;
      end else if (row_next) begin
        // The next row becomes the current one, or is still on its way and will land there
        row_index_q   <= next_index;
        row_loaded_q  <= next_here;
        row_q         <= next_loaded_q ? next_q : row_i;
        next_loaded_q <= 1'b0;
        asked_next_q  <= 1'b0;
      end else if (row_valid_i) begin
        next_loaded_q <= 1'b1;
        next_q        <= row_i;
      end
    end
  end

  // Units a spare read of a die would ask for; none left ends its superblock without a read
  logic [NumDies-1:0][DiePageUnits-1:0] spare_units;
  logic [NumDies-1:0] empty;

  for (genvar d = 0; d < NumDies; d++) begin : g_units
    assign spare_units[d] = unit_mask_i & units_of(plane_mask_i[d] & ~row_q[d*NumPlanes+:NumPlanes]) &
                            from_unit(resume_q[d]);
    assign empty[d] = at_row[d] && row_loaded_q && active_q[d] && !inflight_q[d] && !data_pend_q[d] &&
                      (spare_units[d] == '0);
  end

  // ---------------------------------------------------------------------------
  // Pick a die round robin

  logic [NumDies-1:0] eligible;
  logic [DieWidth-1:0] rr_q;
  logic pick_any;
  die_t pick_die;
  logic pick;

  // A data read waits while its die's scratch slot still holds units of the read before
  assign eligible = active_q & ~inflight_q & at_row & ~empty & ~(data_pend_q & data_hold_i) &
                    {NumDies{row_loaded_q}};

  always_comb begin
    die_t candidate;
    pick_any = 1'b0;
    pick_die = '0;
    for (int step = NumDies; step >= 1; step--) begin
      candidate = rr_q + DieWidth'(step);
      if (eligible[candidate]) begin
        pick_any = 1'b1;
        pick_die = candidate;
      end
    end
  end

  // A new pick waits for the cycle after the port takes the last one, so the port's ready does not reach the
  // request register's enable. Each read returns a beat per unit, so the lost cycle never limits the walk.
  assign pick = pick_any && !req_valid_o;

  // ---------------------------------------------------------------------------
  // Request register

  sb_id_t pick_sb;

  assign pick_sb = identity_i ? sb_id_t'(index_q[pick_die]) : list_i[index_q[pick_die][ListIndexWidth-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_o <= 1'b0;
      req_o       <= '0;
      rr_q        <= '1;
    end else begin
      if (pick) begin
        req_valid_o     <= 1'b1;
        rr_q            <= pick_die;
        req_o           <= '0;
        req_o.opcode    <= FopRead;
        req_o.die       <= pick_die;
        req_o.block     <= pick_sb;
        req_o.page      <= page_q[pick_die];
        if (data_pend_q[pick_die]) begin
          req_o.unit_mask <= data_mask_q[pick_die];
          req_o.dram_base <= data_base_q[pick_die];
        end else begin
          req_o.unit_mask  <= spare_units[pick_die];
          req_o.spare_only <= 1'b1;
        end
      end else if (req_ready_i) begin
        req_valid_o <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Die state

  for (genvar d = 0; d < NumDies; d++) begin : g_die
    logic done_here;
    logic next_page;
    logic next_sb;
    logic [PageWidth:0] page_plus;
    index_t index_plus;

    assign done_here  = done_valid_i && (done_die_i == DieWidth'(d));
    assign page_plus  = {1'b0, page_q[d]} + 1'b1;
    assign index_plus = index_q[d] + 1'b1;

    // A spare read ends the page unless a data read is asked for; a data read ends it unless units are left.
    // A read that resumes after a data read covers only the tail of a page already found live, and its units can
    // all be erased (a plane dropped after a program failure), so it never stops the die.
    always_comb begin
      next_page = 1'b0;
      next_sb   = 1'b0;
      if (done_here) begin
        if (was_data_q[d]) begin
          next_page = spare_units[d] == '0;
        end else if (data_valid_i) begin
          next_page = 1'b0;
        end else if (stop_i && (resume_q[d] == '0)) begin
          next_sb = 1'b1;
        end else begin
          next_page = 1'b1;
        end
        if (next_page && (page_plus >= page_limit_i)) next_sb = 1'b1;
      end
      if (empty[d]) next_sb = 1'b1;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[d]    <= 1'b0;
        inflight_q[d]  <= 1'b0;
        was_data_q[d]  <= 1'b0;
        data_pend_q[d] <= 1'b0;
        index_q[d]     <= '0;
        page_q[d]      <= '0;
        resume_q[d]    <= '0;
        data_mask_q[d] <= '0;
        data_base_q[d] <= '0;
      end else if (start_i) begin
        active_q[d]    <= die_mask_i[d] && (list_count_i != '0) && (page_limit_i != '0);
        inflight_q[d]  <= 1'b0;
        data_pend_q[d] <= 1'b0;
        index_q[d]     <= '0;
        page_q[d]      <= '0;
        resume_q[d]    <= '0;
      end else begin
        if (pick && (pick_die == DieWidth'(d))) begin
          inflight_q[d] <= 1'b1;
          was_data_q[d] <= data_pend_q[d];
        end else if (done_here) begin
          inflight_q[d] <= 1'b0;
        end

        if (done_here && was_data_q[d]) data_pend_q[d] <= 1'b0;
        if (done_here && !was_data_q[d] && data_valid_i) begin
          data_pend_q[d] <= 1'b1;
          data_mask_q[d] <= data_mask_i;
          data_base_q[d] <= data_base_i;
          resume_q[d]    <= resume_i;
        end

        if (next_sb) begin
          page_q[d]   <= '0;
          resume_q[d] <= '0;
          index_q[d]  <= index_plus;
          if (index_plus >= list_count_i) active_q[d] <= 1'b0;
        end else if (next_page) begin
          page_q[d]   <= page_q[d] + 1'b1;
          resume_q[d] <= '0;
        end
      end
    end

    `HSW_ASSERT(DoneOfInflight, done_here |-> inflight_q[d])
    `HSW_ASSERT(DataAskOnlyAfterSpareRead, done_here && data_valid_i |-> !was_data_q[d])
  end

  // End of a walk, one pulse. The start and the first request are a cycle apart, so busy is sampled a cycle late.
  logic busy;
  logic busy_q;

  assign busy = (active_q != '0) || (inflight_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= busy || start_i;
    end
  end

  assign finished_o = busy_q && !busy && !start_i;

  assign query_sb_o   = identity_i ? sb_id_t'(index_q[query_die_i]) :
                                     list_i[index_q[query_die_i][ListIndexWidth-1:0]];
  assign query_page_o = page_q[query_die_i];

  `HSW_ASSERT_HANDSHAKE(ReqHandshake, req_valid_o, req_ready_i, req_o)
  `HSW_ASSERT(PickedDieIdle, pick |-> !inflight_q[pick_die])
  `HSW_ASSERT(DataMaskInPage, done_valid_i && data_valid_i |-> data_mask_i != '0)
  `HSW_ASSERT(RowOnlyWhenAsked, row_valid_i |-> row_asked_q)
  `HSW_ASSERT(NoEmptySpareRead, req_valid_o && req_o.spare_only |-> req_o.unit_mask != '0)

endmodule
