// Program issue and completion of the write allocator
//
// Die-pages ready in their streams go to the scheduler round robin, one program register deep. A die-page whose
// planes were all dropped after a failure is never sent; we complete it ourselves as failed on every plane, in a
// cycle without a scheduler completion, so the rest of the allocator sees one completion stream. Completions also
// drive the programmed-unit statistics and the program-failure exception.
module hsw_alloc_program
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Heads of the streams
    input  logic   [WriteStreams-1:0]                issue_valid_i,
    input  local_t [WriteStreams-1:0]                issue_local_i,
    input  sb_id_t [WriteStreams-1:0]                issue_block_i,
    input  logic   [WriteStreams-1:0][PageWidth-1:0] issue_page_i,
    input  logic   [WriteStreams-1:0][NumPlanes-1:0] issue_planes_i,
    output logic   [WriteStreams-1:0]                issue_take_o,

    // Scheduler
    output logic      prog_valid_o,
    input  logic      prog_ready_i,
    output prog_req_t prog_o,
    input  logic      prog_cpl_valid_i,
    input  prog_cpl_t prog_cpl_i,

    // Completions to the allocator
    output logic      cpl_valid_o,
    output prog_cpl_t cpl_o,

    // Fields of the completed die-page, from its stream, in the completion cycle
    input sb_id_t                 cpl_block_i,
    input logic   [PageWidth-1:0] cpl_page_i,
    input logic   [NumPlanes-1:0] cpl_planes_i,
    input rank_t                  cpl_pad_rank_i,
    input logic   [NumPlanes-1:0] cpl_drop_i,
    input logic                   cpl_data_i,
    input logic   [NumPlanes-1:0] cpl_failed_i,

    output stat_inc_t stat_o,
    output logic      exc_valid_o,
    output exc_t      exc_o
);

  `include "hsw_assert.svh"

  // Round robin over the streams
  logic            prog_valid_q;
  logic            prog_skip_q;
  prog_req_t       prog_q;
  logic            prog_load;
  logic            prog_free;
  logic            skip_cpl;
  logic      [1:0] rr_q;
  logic      [1:0] grant;
  logic            grant_any;

  always_comb begin
    grant = '0;
    grant_any = 1'b0;
    for (int k = 0; k < WriteStreams; k++) begin
      logic [1:0] s;
      s = rr_q + 2'(k);
      if (!grant_any && issue_valid_i[s]) begin
        grant = s;
        grant_any = 1'b1;
      end
    end
  end

  assign skip_cpl = prog_valid_q && prog_skip_q && !prog_cpl_valid_i;
  assign prog_free = !prog_valid_q || (prog_skip_q ? skip_cpl : prog_ready_i);
  assign prog_load = grant_any && prog_free;

  for (genvar s = 0; s < WriteStreams; s++) begin : g_take
    assign issue_take_o[s] = prog_load && (grant == 2'(s));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_valid_q <= 1'b0;
      prog_skip_q  <= 1'b0;
      rr_q         <= '0;
    end else begin
      if (prog_load) begin
        prog_valid_q <= 1'b1;
        prog_skip_q  <= issue_planes_i[grant] == '0;
        rr_q         <= grant + 1'b1;
      end else if (prog_free) begin
        prog_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prog_load) begin
      prog_q.stream <= stream_e'(grant);
      prog_q.die <= {
        issue_local_i[grant][DieInChannelWidth:1], issue_local_i[grant][LocalWidth-1-:ChannelWidth]
      };
      prog_q.plane_mask <= issue_planes_i[grant];
      prog_q.block <= issue_block_i[grant];
      prog_q.page <= issue_page_i[grant];
      prog_q.unit_mask <= unit_mask_of(issue_planes_i[grant]);
      prog_q.stage_id <= stage_id_of(issue_local_i[grant], grant);
    end
  end

  assign prog_valid_o = prog_valid_q && !prog_skip_q;
  assign prog_o = prog_q;

  // Completion merge
  prog_cpl_t skip_data;

  always_comb begin
    skip_data              = '0;
    skip_data.stage_id     = prog_q.stage_id;
    skip_data.result       = FopProgramFail;
    skip_data.plane_result = {NumPlanes{FopProgramFail}};
  end

  assign cpl_valid_o = prog_cpl_valid_i || skip_cpl;
  assign cpl_o = prog_cpl_valid_i ? prog_cpl_i : skip_data;

  // Statistics and program-failure exception, one cycle after the completion
  logic                        cpl_q;
  logic        [NumPlanes-1:0] cpl_failed_q;
  logic        [          1:0] cpl_stream_q;
  die_t                        cpl_die_q;
  sb_id_t                      cpl_block_q;
  logic        [PageWidth-1:0] cpl_page_q;
  logic        [NumPlanes-1:0] cpl_planes_q;
  rank_t                       cpl_pad_rank_q;
  logic        [NumPlanes-1:0] cpl_drop_q;
  logic                        cpl_data_q;
  rank_t                       prog_data;
  rank_t                       prog_total;
  stat_inc_t                   stat_q;
  logic                        exc_valid_q;
  exc_t                        exc_q;

  // Units programmed are those on planes that took the program and reported no failure
  logic [NumPlanes-1:0] ok_planes;

  assign ok_planes = cpl_planes_q & ~cpl_drop_q & ~cpl_failed_q;

  always_comb begin
    rank_t start;
    prog_data  = '0;
    prog_total = unit_total(ok_planes);
    for (int p = 0; p < NumPlanes; p++) begin
      start = unit_rank(cpl_planes_q, PlaneWidth'(p), '0);
      if (ok_planes[p] && (cpl_pad_rank_q > start))
        prog_data = prog_data + (((cpl_pad_rank_q - start) > rank_t'(UnitsPerPage)) ? rank_t'(UnitsPerPage) :
                                                                                      (cpl_pad_rank_q - start));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_q       <= 1'b0;
      stat_q      <= '0;
      exc_valid_q <= 1'b0;
    end else begin
      cpl_q       <= cpl_valid_o;
      stat_q      <= '0;
      exc_valid_q <= cpl_q && (cpl_failed_q != '0);
      if (cpl_q && (ok_planes != '0)) begin
        if (cpl_data_q && (cpl_stream_q == 2'(StreamHost)))
          stat_q[StatHostUnitsProg] <= StatIncWidth'(prog_data);
        else if (cpl_data_q) stat_q[StatGcUnitsProg] <= StatIncWidth'(prog_data);
        stat_q[StatPadUnitsProg] <= StatIncWidth'(prog_total - prog_data);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_valid_o) begin
      cpl_failed_q   <= cpl_failed_i;
      cpl_stream_q   <= stream_of(cpl_o.stage_id);
      cpl_die_q      <= {cpl_o.stage_id[DieInChannelWidth:1], cpl_o.stage_id[StageIdWidth-1-:ChannelWidth]};
      cpl_block_q    <= cpl_block_i;
      cpl_page_q     <= cpl_page_i;
      cpl_planes_q   <= cpl_planes_i;
      cpl_pad_rank_q <= cpl_pad_rank_i;
      cpl_drop_q     <= cpl_drop_i;
      cpl_data_q     <= cpl_data_i;
    end
    if (cpl_q) begin
      exc_q.code <= ExcProgramFail;
      exc_q.info <= {cpl_die_q, cpl_block_q, cpl_page_q};
    end
  end

  assign stat_o = stat_q;
  assign exc_valid_o = exc_valid_q;
  assign exc_o = exc_q;

  // Checks
  `HSW_ASSERT_HANDSHAKE(ProgHandshake, prog_valid_o, prog_ready_i, prog_o)
  `HSW_ASSERT(SkipHasNoPlanes, prog_valid_q && prog_skip_q |-> prog_q.plane_mask == '0)
  `HSW_ASSERT(IssueHasPlanes, prog_valid_o |-> prog_q.plane_mask != '0)
  `HSW_ASSERT(TakeReady, issue_take_o != '0 |-> $onehot(issue_take_o))
  `HSW_ASSERT_KNOWN(CplValidKnown, prog_cpl_valid_i)

endmodule
