// Map cache data banks, one single-port RAM and one write buffer per way
//
// A modified line goes into its way's write buffer, which drains into the RAM in any cycle the bank is not read.
// A read of a line still in the buffer takes the buffer's copy. When a write finds the buffer holding another line,
// the old line is forced into the RAM in that cycle, and conflict_o asks the pipeline one cycle ahead to keep the
// read port free for it.
module hsw_map_banks
  import hsw_pkg::*;
  import hsw_map_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Read in the lookup stage, of every way the op there may use
    input logic     [MapCacheWays-1:0] read_ways_i,
    input map_set_t                    read_set_i,

    // Line as seen one cycle after its read
    input  map_way_t  lookup_way_i,
    input  map_set_t  lookup_set_i,
    output map_line_t lookup_line_o,

    // Write from the write stage
    input logic      write_i,
    input map_way_t  write_way_i,
    input map_set_t  write_set_i,
    input map_line_t write_line_i,

    // Op that may write next cycle
    input  logic     probe_i,
    input  map_way_t probe_way_i,
    input  map_set_t probe_set_i,
    output logic     conflict_o
);

  `include "hsw_assert.svh"

  localparam int unsigned Ways = MapCacheWays;

  logic [Ways-1:0] wbuf_valid_q;
  map_set_t wbuf_set_q[Ways];
  map_line_t wbuf_data_q[Ways];
  map_line_t bank_rdata[Ways];
  logic [Ways-1:0] bank_read;
  logic [Ways-1:0] bank_write;
  logic [Ways-1:0] forced_drain;
  logic [Ways-1:0] drain;

  for (genvar w = 0; w < Ways; w++) begin : g_bank
    assign bank_read[w] = read_ways_i[w];
    assign bank_write[w] = write_i && write_way_i == map_way_t'(w);
    assign forced_drain[w] = bank_write[w] && wbuf_valid_q[w] && wbuf_set_q[w] != write_set_i;
    assign drain[w] = forced_drain[w] || (wbuf_valid_q[w] && !bank_read[w] && !bank_write[w]);

    hsw_ram_sp #(
        .Depth(MapCacheSets),
        .Width(MapLineBits)
    ) u_bank (
        .clk_i  (clk_i),
        .req_i  (bank_read[w] || drain[w]),
        .we_i   (drain[w]),
        .addr_i (drain[w] ? wbuf_set_q[w] : read_set_i),
        .wdata_i(wbuf_data_q[w]),
        .rdata_o(bank_rdata[w])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wbuf_valid_q[w] <= 1'b0;
        wbuf_set_q[w]   <= '0;
      end else if (bank_write[w]) begin
        wbuf_valid_q[w] <= 1'b1;
        wbuf_set_q[w]   <= write_set_i;
      end else if (drain[w]) begin
        wbuf_valid_q[w] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (bank_write[w]) wbuf_data_q[w] <= write_line_i;
    end

    `HSW_ASSERT(ForcedDrainHasPort, !(forced_drain[w] && bank_read[w]))
  end

  // A read is never drained in the cycle it happens, so the buffer here is at least as new as the RAM copy
  assign lookup_line_o = (wbuf_valid_q[lookup_way_i] && wbuf_set_q[lookup_way_i] == lookup_set_i) ?
      wbuf_data_q[lookup_way_i] : bank_rdata[lookup_way_i];

  // Assume no drain this cycle, so the prediction covers every forced drain
  always_comb begin
    conflict_o = 1'b0;
    if (probe_i) begin
      if (write_i && write_way_i == probe_way_i) begin
        conflict_o = write_set_i != probe_set_i;
      end else begin
        conflict_o = wbuf_valid_q[probe_way_i] && wbuf_set_q[probe_way_i] != probe_set_i;
      end
    end
  end

endmodule
