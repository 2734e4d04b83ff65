// Staged-buffer lookup for reads
//
// A read's PPA is registered, compared against the one staging entry per data stream that its die and page index
// can name, and the handles of all three candidates are read in the same cycle. The answer leaves one cycle later.
// A unit of a failed plane is found in its staging entry until the re-placement buffer holds it, and there after,
// because the buffer's answer comes first. The release engine shares the handle RAMs' read port in cycles without a
// lookup.
module hsw_alloc_lookup
  import hsw_pkg::*;
  import hsw_alloc_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Handles, written in the commit cycle
    input logic                       commit_write_i,
    input logic [HandleAddrWidth-1:0] commit_addr_i,
    input handle_t                    commit_handle_i,

    // Lookups
    input  logic            lookup_valid_i,
    input  ppa_t            lookup_ppa_i,
    output logic            lookup_rsp_valid_o,
    output buf_lookup_rsp_t lookup_rsp_o,

    // Registered lookup, to the banks, the release engine and the re-placement buffer
    output logic   lookup_q_o,
    output ppa_t   lookup_ppa_o,
    output local_t lookup_local_o,

    // Candidate entry of each stream; the system stream's is never looked at
    input logic   [WriteStreams-1:0]                lookup_live_i,
    input logic   [WriteStreams-1:0][NumPlanes-1:0] lookup_held_i,
    input sb_id_t [WriteStreams-1:0]                lookup_block_i,
    input logic   [WriteStreams-1:0][PageWidth-1:0] lookup_page_i,
    input logic   [WriteStreams-1:0][NumPlanes-1:0] lookup_planes_i,
    input rank_t  [WriteStreams-1:0]                lookup_bound_i,
    output logic  [DataStreams-1:0]                pin_o,

    // Entry the release engine is reading, whose released units must not be found
    input logic                   releasing_i,
    input stage_id_t              releasing_id_i,
    input logic   [NumPlanes-1:0] releasing_lost_i,

    // Re-placement buffer hit in the same cycle
    input  logic                            rpl_hit_i,
    input  handle_t                         rpl_handle_i,
    input  logic [$clog2(ReplaceDepth)-1:0] rpl_idx_i,
    output logic                            rpl_pin_o,

    // Release engine reads
    input  logic                       rel_rd_req_i,
    input  logic [HandleAddrWidth-1:0] rel_rd_addr_i,
    output handle_t                    rel_rd_data_o
);

  `include "hsw_assert.svh"

  // One handle RAM per data stream, addressed by {entry, unit}, so a lookup's read address comes straight from the
  // registered PPA and the compare only picks among the answers. The macro's address and enable pins want flops.
  localparam int unsigned BankAddrWidth = LocalWidth + UnitIdxWidth;
  localparam int unsigned BankDepth = 1 << BankAddrWidth;

  logic                          lookup_q;
  ppa_t                          lookup_ppa_q;
  ppa_fields_t                   fields;
  local_t                        local_index;
  logic        [DataStreams-1:0] hit;
  logic        [DataStreams-1:0] staged;
  logic                          hit_any;
  logic        [            1:0] hit_stream;
  logic                          rsp_valid_q;
  logic                          rsp_hit_q;
  logic                          rsp_rpl_q;
  stage_id_t                     rsp_id_q;
  handle_t                       rsp_rpl_handle_q;
  handle_t                       handle_rdata;
  handle_t     [DataStreams-1:0] bank_rdata;
  logic        [            1:0] bank_sel_q;

  assign fields = ppa_fields_t'(lookup_ppa_q);
  assign local_index = local_of_ppa(fields);
  assign lookup_q_o = lookup_q;
  assign lookup_ppa_o = lookup_ppa_q;
  assign lookup_local_o = local_index;

  logic [BankAddrWidth-1:0] rd_addr;
  logic [BankAddrWidth-1:0] wr_addr;
  logic [              1:0] wr_stream;

  assign rd_addr = lookup_q ? {local_index, fields.plane, fields.unit} :
                              {local_of(rel_rd_addr_i[HandleAddrWidth-1-:StageIdWidth]),
                               rel_rd_addr_i[UnitIdxWidth-1:0]};
  assign wr_addr = {local_of(commit_addr_i[HandleAddrWidth-1-:StageIdWidth]), commit_addr_i[UnitIdxWidth-1:0]};
  assign wr_stream = stream_of(commit_addr_i[HandleAddrWidth-1-:StageIdWidth]);

  for (genvar s = 0; s < DataStreams; s++) begin : g_bank
    hsw_ram_1r1w #(
        .Depth(BankDepth),
        .Width(HandleWidth)
    ) u_handles (
        .clk_i    (clk_i),
        .rd_req_i (lookup_q || rel_rd_req_i),
        .rd_addr_i(rd_addr),
        .rd_data_o(bank_rdata[s]),
        .wr_req_i (commit_write_i && (wr_stream == 2'(s))),
        .wr_addr_i(wr_addr),
        .wr_data_i(commit_handle_i)
    );
  end

  // The bank to answer from, chosen in the read cycle
  always_ff @(posedge clk_i) begin
    if (lookup_q || rel_rd_req_i)
      bank_sel_q <= lookup_q ? hit_stream : stream_of(rel_rd_addr_i[HandleAddrWidth-1-:StageIdWidth]);
  end

  always_comb begin
    unique case (bank_sel_q)
      2'(StreamGc):   handle_rdata = bank_rdata[StreamGc];
      2'(StreamCold): handle_rdata = bank_rdata[StreamCold];
      default:        handle_rdata = bank_rdata[StreamHost];
    endcase
  end

  assign rel_rd_data_o = handle_rdata;

  // Compare. A unit that the re-placement buffer holds is answered from there, so that reads stop pinning its
  // staging entry, whose hold would otherwise keep the unit's CAS from being sent for as long as reads come.
  always_comb begin
    for (int s = 0; s < DataStreams; s++) begin
      staged[s] = (lookup_live_i[s] || lookup_held_i[s][fields.plane]) && (lookup_block_i[s] == fields.block) &&
                  (lookup_page_i[s] == fields.page) && lookup_planes_i[s][fields.plane] &&
                  (unit_rank(lookup_planes_i[s], fields.plane, fields.unit) < lookup_bound_i[s]) &&
                  !(releasing_i && (releasing_id_i == stage_id_of(local_index, 2'(s))) &&
                    !releasing_lost_i[fields.plane]);
      hit[s] = staged[s] && !rpl_hit_i;
    end
    hit_stream = '0;
    for (int s = DataStreams - 1; s >= 0; s--) begin
      if (staged[s]) hit_stream = 2'(s);
    end
  end

  assign hit_any = hit != '0;

  for (genvar s = 0; s < DataStreams; s++) begin : g_pin
    assign pin_o[s] = lookup_q && hit_any && (hit_stream == 2'(s));
  end

  assign rpl_pin_o = lookup_q && rpl_hit_i;

  // Answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q    <= 1'b0;
      rsp_valid_q <= 1'b0;
      rsp_hit_q   <= 1'b0;
      rsp_rpl_q   <= 1'b0;
    end else begin
      lookup_q    <= lookup_valid_i;
      rsp_valid_q <= lookup_q;
      rsp_hit_q   <= lookup_q && (hit_any || rpl_hit_i);
      rsp_rpl_q   <= rpl_pin_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_valid_i) lookup_ppa_q <= lookup_ppa_i;
    if (lookup_q) begin
      rsp_id_q <= hit_any ? stage_id_of(local_index, hit_stream) :
                            stage_id_of(local_t'(rpl_idx_i), 2'(StreamSys));
      rsp_rpl_handle_q <= rpl_handle_i;
    end
  end

  assign lookup_rsp_valid_o = rsp_valid_q;

  always_comb begin
    lookup_rsp_o = '0;
    lookup_rsp_o.hit = rsp_hit_q;
    if (rsp_hit_q) begin
      lookup_rsp_o.buf_handle = rsp_rpl_q ? rsp_rpl_handle_q : handle_rdata;
      lookup_rsp_o.stage_id   = rsp_id_q;
    end
  end

  logic unused_sys;
  assign unused_sys = ^{lookup_live_i[StreamSys], lookup_held_i[StreamSys], lookup_block_i[StreamSys],
                        lookup_page_i[StreamSys], lookup_planes_i[StreamSys], lookup_bound_i[StreamSys]};

  // Checks
  `HSW_ASSERT(LookupOneHit, lookup_q |-> $onehot0(staged))
  // A unit found in both places names one buffer
  `HSW_ASSERT(BufferHitSameHandle,
              $past(lookup_q && rpl_hit_i && (staged != '0)) |-> rsp_rpl_handle_q == handle_rdata)
  `HSW_ASSERT(ReleaseReadsFree, rel_rd_req_i |-> !lookup_q)
  `HSW_ASSERT(HandleWriteData, commit_write_i |-> wr_stream < 2'(DataStreams))
  `HSW_ASSERT(ReleaseReadData, rel_rd_req_i |-> stream_of(rel_rd_addr_i[HandleAddrWidth-1-:StageIdWidth]) <
                                                2'(DataStreams))
  `HSW_ASSERT_KNOWN(LookupValidKnown, lookup_valid_i)

endmodule
