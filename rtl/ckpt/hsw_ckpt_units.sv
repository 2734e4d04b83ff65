// Checkpoint units handed to the system stream
//
// A job walks its parts in order (map table, superblock table image, bad-block table, or the record alone) twice,
// once per copy, and hands one unit per cycle while a tag is free. The last unit of each copy goes with flush, and
// the second copy starts only once every unit of the first has been programmed, so the two copies of a unit never
// share a die-page. A unit that completes with ok low is handed again under its own tag, ahead of new units.
// Completions name the superblocks used, which we list once each for the checkpoint record.
module hsw_ckpt_units
  import hsw_pkg::*;
#(
    parameter int unsigned Tags = 32,
    parameter int unsigned MaxSbs = 48,
    localparam int unsigned TagIdWidth = $clog2(Tags),
    localparam int unsigned SbCountOutWidth = $clog2(MaxSbs + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Job
    input  logic                              start_i,
    input  logic                              record_i,
    input  logic           [CountWidth-1:0]   map_units_i,
    input  logic           [CountWidth-1:0]   table_units_i,
    input  dram_addr_t                        map_base_i,
    input  dram_addr_t                        sbt_base_i,
    input  dram_addr_t                        bbt_base_i,
    input  dram_addr_t                        record_base_i,
    input  seq_t                              c_i,
    input  logic           [31:0]             gen_i,
    output logic                              busy_o,
    output logic                              done_o,
    output ppa_t           [1:0]              record_ppa_o,
    output logic           [SbCountOutWidth-1:0] sb_count_o,
    output sb_id_t         [MaxSbs-1:0]       sb_list_o,

    // System stream
    output logic          sys_req_valid_o,
    input  logic          sys_req_ready_i,
    output sys_unit_req_t sys_req_o,
    input  logic          sys_cpl_valid_i,
    input  sys_unit_cpl_t sys_cpl_i
);

  `include "hsw_assert.svh"

  localparam int unsigned UnitBytesLog2 = 12;

  typedef struct packed {
    logic                  copy;
    ckpt_part_e            part;
    logic [CountWidth-1:0] index;
  } unit_t;

  typedef logic [TagIdWidth-1:0] tag_id_t;

  // Walk of the parts
  logic                  active_q;
  logic                  new_left_q;
  logic                  copy_q;
  logic                  copy_wait_q;
  logic                  drained;
  ckpt_part_e            part_q;
  logic [CountWidth-1:0] index_q;
  logic [CountWidth-1:0] part_units;
  logic                  part_last;

  always_comb begin
    unique case (part_q)
      CkptPartMap: part_units = map_units_i;
      CkptPartSbt: part_units = table_units_i;
      CkptPartBbt: part_units = table_units_i;
      default:     part_units = CountWidth'(1);
    endcase
  end

  assign part_last = (index_q + 1'b1) >= part_units;

  // Tags in flight and the retry queue
  logic    [Tags-1:0] out_q;
  unit_t   [Tags-1:0] table_q;
  tag_id_t            free_tag;
  logic               tag_free;
  logic               retry_valid;
  tag_id_t            retry_tag;
  logic               retry_pop;
  logic               retry_push;
  tag_id_t            retry_push_tag;
  logic               retry_ready;
  logic [TagIdWidth:0] retry_count;

  always_comb begin
    free_tag = '0;
    for (int t = Tags - 1; t >= 0; t--) begin
      if (!out_q[t]) free_tag = tag_id_t'(t);
    end
  end

  assign tag_free = !(&out_q);

  hsw_fifo #(
      .Width(TagIdWidth),
      .Depth(Tags)
  ) u_retry_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(retry_push),
      .push_ready_o(retry_ready),
      .push_data_i (retry_push_tag),
      .pop_valid_o (retry_valid),
      .pop_ready_i (retry_pop),
      .pop_data_o  (retry_tag),
      .count_o     (retry_count)
  );

  // Request queue. Units wait in a two-entry queue, so the issue decision does not depend on the stream's ready,
  // which comes late in the cycle from the map commit.
  localparam int unsigned ReqDepth = 2;

  logic          req_room;
  logic          issue_retry;
  logic          issue_new;
  unit_t         issue_unit;
  tag_id_t       issue_tag;
  logic          issue_flush;
  dram_addr_t    part_base;
  sys_unit_req_t issue_req;
  logic [$clog2(ReqDepth):0] req_count;

  assign issue_retry = active_q && req_room && retry_valid;
  assign issue_new   = active_q && req_room && !retry_valid && new_left_q && tag_free && !copy_wait_q;
  assign retry_pop   = issue_retry;
  assign issue_unit  = issue_retry ? table_q[retry_tag] : unit_t'{copy: copy_q, part: part_q, index: index_q};
  assign issue_tag   = issue_retry ? retry_tag : free_tag;

  // Flush at the end of each copy, and when nothing else is left to hand after this unit
  assign issue_flush = issue_retry ? ((!new_left_q || copy_wait_q) && retry_count == (TagIdWidth + 1)'(1)) :
                                     (part_last && (part_q == CkptPartBbt || part_q == CkptPartRecord));

  always_comb begin
    unique case (issue_unit.part)
      CkptPartMap: part_base = map_base_i;
      CkptPartSbt: part_base = sbt_base_i;
      CkptPartBbt: part_base = bbt_base_i;
      default:     part_base = record_base_i;
    endcase
  end

  always_comb begin
    issue_req        = '0;
    issue_req.client = SysClientCkpt;
    issue_req.tag    = SysTagWidth'(issue_tag);
    issue_req.src    = part_base + (dram_addr_t'(issue_unit.index) << UnitBytesLog2);
    issue_req.spare  = '{
        stype: SpareCheckpoint,
        stream: StreamSys,
        flags: issue_unit.part,
        aux: '0,
        lba: {gen_i[CkptGenWidth-1:0], issue_unit.index[CkptIndexWidth-1:0]},
        seq: c_i
    };
    issue_req.flush  = issue_flush;
  end

  hsw_fifo #(
      .Width($bits(sys_unit_req_t)),
      .Depth(ReqDepth)
  ) u_req_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(issue_retry || issue_new),
      .push_ready_o(req_room),
      .push_data_i (issue_req),
      .pop_valid_o (sys_req_valid_o),
      .pop_ready_i (sys_req_ready_i),
      .pop_data_o  (sys_req_o),
      .count_o     (req_count)
  );

  // Part walk, once per copy
  ckpt_part_e first_part;

  always_comb begin
    if (record_i) begin
      first_part = CkptPartRecord;
    end else if (map_units_i == '0) begin
      first_part = CkptPartSbt;
    end else begin
      first_part = CkptPartMap;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q   <= 1'b0;
      new_left_q <= 1'b0;
      copy_q     <= 1'b0;
      copy_wait_q <= 1'b0;
      part_q     <= CkptPartMap;
      index_q    <= '0;
    end else if (start_i) begin
      active_q   <= 1'b1;
      new_left_q <= 1'b1;
      copy_q     <= 1'b0;
      copy_wait_q <= 1'b0;
      index_q    <= '0;
      part_q     <= first_part;
    end else begin
      if (copy_wait_q && drained) copy_wait_q <= 1'b0;
      if (issue_new) begin
        if (!part_last) begin
          index_q <= index_q + 1'b1;
        end else if (part_q == CkptPartMap || part_q == CkptPartSbt) begin
          part_q  <= ckpt_part_e'(part_q + 1'b1);
          index_q <= '0;
        end else if (!copy_q) begin
          copy_q      <= 1'b1;
          copy_wait_q <= 1'b1;
          part_q  <= first_part;
          index_q <= '0;
        end else begin
          new_left_q <= 1'b0;
        end
      end
      if (done_o) active_q <= 1'b0;
    end
  end

  // Completions, registered once
  logic          cpl_valid_q;
  sys_unit_cpl_t cpl_q;
  tag_id_t       cpl_tag;
  logic          cpl_ok;
  logic          cpl_fail;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_valid_q <= 1'b0;
    end else begin
      cpl_valid_q <= sys_cpl_valid_i && sys_cpl_i.client == SysClientCkpt && active_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sys_cpl_valid_i) cpl_q <= sys_cpl_i;
  end

  assign cpl_tag        = tag_id_t'(cpl_q.tag);

  logic unused_cpl;
  assign unused_cpl = ^{cpl_q.client, cpl_q.tag, gen_i[31:CkptGenWidth], issue_unit.copy};
  assign cpl_ok         = cpl_valid_q && cpl_q.ok;
  assign cpl_fail       = cpl_valid_q && !cpl_q.ok;
  assign retry_push     = cpl_fail;
  assign retry_push_tag = cpl_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
    end else begin
      for (int t = 0; t < Tags; t++) begin
        if (issue_new && free_tag == tag_id_t'(t)) begin
          out_q[t] <= 1'b1;
        end else if (cpl_ok && cpl_tag == tag_id_t'(t)) begin
          out_q[t] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_new) table_q[free_tag] <= unit_t'{copy: copy_q, part: part_q, index: index_q};
  end

  // Superblocks used, in completion order, each listed once
  logic   [SbCountOutWidth-1:0] sb_count_q;
  sb_id_t [MaxSbs-1:0]          sb_list_q;
  sb_id_t                       cpl_sb;
  logic   [MaxSbs-1:0]          sb_listed;
  logic                         sb_new;

  assign cpl_sb = cpl_q.ppa[PpaWidth-1-:SbIdWidth];

  always_comb begin
    for (int k = 0; k < MaxSbs; k++) begin
      sb_listed[k] = (SbCountOutWidth'(k) < sb_count_q) && (sb_list_q[k] == cpl_sb);
    end
  end

  assign sb_new = cpl_ok && table_q[cpl_tag].part != CkptPartRecord && (sb_listed == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_count_q   <= '0;
      record_ppa_o <= '0;
    end else begin
      if (start_i && !record_i) begin
        sb_count_q <= '0;
      end else if (sb_new && sb_count_q != SbCountOutWidth'(MaxSbs)) begin
        sb_count_q <= sb_count_q + 1'b1;
      end
      if (cpl_ok && table_q[cpl_tag].part == CkptPartRecord) record_ppa_o[table_q[cpl_tag].copy] <= cpl_q.ppa;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_new && sb_count_q != SbCountOutWidth'(MaxSbs)) sb_list_q[sb_count_q] <= cpl_sb;
  end

  assign sb_count_o = sb_count_q;
  assign sb_list_o  = sb_list_q;

  // Done once every unit is handed and programmed
  assign drained = (req_count == '0) && (out_q == '0) && !retry_valid && !cpl_valid_q;
  assign done_o  = active_q && !new_left_q && drained && !start_i;
  assign busy_o = active_q;

  // Checks
  `HSW_ASSERT(CompletionInFlight, cpl_valid_q |-> out_q[cpl_tag])
  `HSW_ASSERT(SuperblockListFits, sb_new |-> sb_count_q != SbCountOutWidth'(MaxSbs))
  `HSW_ASSERT(RetryNoOverflow, retry_push |-> retry_ready)
  `HSW_ASSERT(StartWhenIdle, start_i |-> !active_q)
  `HSW_ASSERT_HANDSHAKE(SysReqHandshake, sys_req_valid_o, sys_req_ready_i, sys_req_o)
  `HSW_ASSERT_KNOWN(SysCplValidKnown, sys_cpl_valid_i)

endmodule
