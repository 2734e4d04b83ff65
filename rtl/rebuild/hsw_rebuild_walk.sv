// Rebuild die walker
//
// We keep one system op in flight on every die in use and walk each die through the same list of superblocks, page
// by page, with spare-only reads. When a read ends, the caller's verdict either moves the die on, drops the rest of
// that superblock on the die, or asks for a data read of some units of the page, after which the page is read again
// from a given unit. Dies never wait for each other.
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
    output logic                                 finished_o,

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
  // Pick a die round robin

  logic [NumDies-1:0] eligible;
  logic [DieWidth-1:0] rr_q;
  logic pick_any;
  die_t pick_die;
  logic pick;

  assign eligible = active_q & ~inflight_q;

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
          req_o.unit_mask  <= unit_mask_i & units_of(plane_mask_i[pick_die]) & from_unit(resume_q[pick_die]);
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
          next_page = (unit_mask_i & units_of(plane_mask_i[d]) & from_unit(resume_q[d])) == '0;
        end else if (data_valid_i) begin
          next_page = 1'b0;
        end else if (stop_i && (resume_q[d] == '0)) begin
          next_sb = 1'b1;
        end else begin
          next_page = 1'b1;
        end
        if (next_page && (page_plus >= page_limit_i)) next_sb = 1'b1;
      end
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

endmodule
