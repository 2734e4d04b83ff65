// Shared state of the testbench models and the reference model imports
package hsw_tb_pkg;
  import hsw_pkg::*;

  // Reference model
  import "DPI-C" function void ref_reset(input int unsigned lba_count);
  import "DPI-C" function void ref_cmd_send(input int unsigned id, input int op, input int fua,
                                            input int unsigned lba, input int unsigned count,
                                            input longint unsigned tag);
  import "DPI-C" function int ref_cmd_done(input int unsigned id, input int status);
  import "DPI-C" function int ref_read_data(input int unsigned id, input longint unsigned tag);
  import "DPI-C" function longint unsigned ref_read_expect(input int unsigned id);
  import "DPI-C" function int ref_read_expect_mapped(input int unsigned id);
  import "DPI-C" function int ref_buf_release(input longint unsigned tag);
  import "DPI-C" function string ref_message();
  import "DPI-C" function int ref_unit_programmed(input longint unsigned tag, input int unsigned lba,
                                                  input int unsigned ppa);
  import "DPI-C" function void ref_host_program_failed();
  import "DPI-C" function int ref_unit_erased(input longint unsigned tag, input int unsigned lba,
                                              input int unsigned ppa);
  import "DPI-C" function int ref_tag_programmed(input longint unsigned tag);
  import "DPI-C" function void ref_uncorrectable(input int unsigned lba);
  import "DPI-C" function void ref_readback_reset();
  import "DPI-C" function int ref_readback_ppa(input int unsigned lba, input int unsigned ppa);
  import "DPI-C" function int ref_current_mapped(input int unsigned lba);
  import "DPI-C" function longint unsigned ref_current_value(input int unsigned lba);
  import "DPI-C" function int unsigned ref_pending(input int unsigned lba);

  // Write amplification model
  import "DPI-C" function void wa_init(input int unsigned channels, input int unsigned dies_per_channel,
                                       input int unsigned blocks, input int unsigned pages,
                                       input int unsigned lba_count, input int unsigned start_on,
                                       input int unsigned start_off, input int cold_en);
  import "DPI-C" function void wa_set_bad(input int unsigned sb, input int unsigned die,
                                          input int unsigned plane);
  import "DPI-C" function int unsigned wa_sb_capacity(input int unsigned sb);
  import "DPI-C" function longint unsigned wa_raw_units();
  import "DPI-C" function void wa_host_write(input int unsigned lba);
  import "DPI-C" function void wa_trim(input int unsigned lba, input int unsigned count);
  import "DPI-C" function void wa_mark();
  import "DPI-C" function longint unsigned wa_host_units();
  import "DPI-C" function longint unsigned wa_gc_units();
  import "DPI-C" function int unsigned wa_free_min();
  import "DPI-C" function void wa_victim_policy(input int cost_benefit);
  import "DPI-C" function void wa_ckpt_request();
  import "DPI-C" function void wa_rebuild_done();
  import "DPI-C" function longint unsigned wa_count(input int kind);

  // Power loss
  import "DPI-C" function int unsigned ref_power_cut();
  import "DPI-C" function int ref_cut_pending();
  import "DPI-C" function int unsigned ref_cut_versions(input int unsigned lba);
  import "DPI-C" function int unsigned ref_cut_finish();

  // Handle ranges owned by the front end
  localparam logic [31:0] WriteHandleBase = 32'h0100_0000;
  localparam logic [31:0] ReadHandleBase = 32'h4000_0000;
  localparam logic [63:0] PadTag = 64'h5A5A_A5A5_0F0F_F0F0;

  function automatic bit is_write_handle(logic [31:0] handle);
    return handle >= WriteHandleBase && handle < ReadHandleBase;
  endfunction

  function automatic bit is_read_handle(logic [31:0] handle);
    return handle >= ReadHandleBase;
  endfunction

  // Geometry in use, set by the firmware model
  int unsigned geo_channels = 2;
  int unsigned geo_dies_per_channel = 2;
  int unsigned geo_blocks = 32;
  int unsigned geo_pages = 16;
  int unsigned geo_lba_count = 0;
  int unsigned gc_buf_base = 32'h0001_0000;
  int unsigned gc_buf_count = 128;

  // Preloaded bad blocks: key {sb, die, plane}
  bit bad_block[int unsigned];

  function automatic int unsigned block_key(int unsigned block, int unsigned die, int unsigned plane);
    return (block << 8) | (die << 2) | plane;
  endfunction

  function automatic bit is_gc_handle(logic [31:0] handle);
    return handle >= gc_buf_base && handle < gc_buf_base + gc_buf_count;
  endfunction

  // Buffer contents: one 64-bit tag per 4 KiB buffer
  logic [63:0] host_buf[int unsigned];
  logic [63:0] gc_buf[int unsigned];
  bit host_released[int unsigned];
  logic [31:0] host_read_ppa[int unsigned];
  longint unsigned read_accept_cycle[int unsigned];

  // Run state
  longint unsigned cycle = 0;
  longint unsigned last_progress = 0;
  int unsigned error_count = 0;
  int unsigned error_limit = 20;

  // Read-latency monitor
  bit rdlat_check = 0;
  int unsigned rdlat_max = 0;
  longint unsigned rdlat_reads = 0;
  longint unsigned rdlat_behind_one = 0;

  // Flash statistics
  longint unsigned st_host_units = 0;
  longint unsigned st_gc_units = 0;
  longint unsigned st_pad_units = 0;
  longint unsigned st_other_units = 0;
  // programmed units by kind: pads by their spare's stream (footer die-page pads apart), checkpoint units by part
  longint unsigned st_pad_stream[4] = '{default: 0};
  longint unsigned st_footer_pad_units = 0;
  longint unsigned st_footer_units = 0;
  longint unsigned st_journal_units = 0;
  longint unsigned st_ckpt_part_units[4] = '{default: 0};
  longint unsigned st_anchor_units = 0;
  longint unsigned st_programs = 0;
  longint unsigned st_erases = 0;
  longint unsigned st_reads = 0;
  longint unsigned st_host_hits = 0;
  longint unsigned st_gc_hits = 0;
  longint unsigned st_suspend_reads = 0;

  longint unsigned st_cold_units = 0;

  // GC buffers named by a BUFFER_HIT and not yet released by copy-done
  int unsigned gc_pin[int unsigned];
  logic [31:0] gc_pin_lba[int unsigned];
  longint unsigned gc_reads_while_pinned = 0;
  longint unsigned gc_pin_max_cycles = 0;

  // GC reads seen at the flash ports, offered to the test sequences
  bit gc_read_watch = 0;
  logic [31:0] gc_read_lbas[$];
  int unsigned gc_read_blocks[$];
  longint unsigned gc_read_at[$];
  bit gc_handle_used[int unsigned];
  longint unsigned gc_units_read = 0;

  // Trims accepted at the command port, key {lba, count}, for the journal check
  bit trim_accepted[longint unsigned];

  // Trim records found in programmed journal units, key {lba, count}
  bit trim_journaled[longint unsigned];

  // Erase ordering against host reads
  longint unsigned erase_cycle[int unsigned];
  int unsigned host_reads_at_die[int unsigned];
  longint unsigned victim_block_reads = 0;
  longint unsigned host_read_done_at[int unsigned];
  longint unsigned gc_last_read_at[int unsigned];
  longint unsigned erase_after_late_read = 0;
  longint unsigned erase_read_gap_min = 0;
  bit victim_block[int unsigned];
  int unsigned victim_new[$];
  longint unsigned last_gc_op = 0;
  bit pin_trace = 0;

  // Injected failures seen by the dies: {plane, die, block, page}, and data lost under GC reads by LBA
  int unsigned erase_fail_log[$];
  int unsigned prog_fail_log[$];
  logic [63:0] gc_uncorr_tag[int unsigned];

  // Self-tests provoke checks on purpose and count them here instead
  bit errors_expected = 0;
  int unsigned expected_hits = 0;

  // A run with errors must end with a failing exit code in every simulator
  function automatic void end_run();
`ifdef VERILATOR
    if (error_count != 0) $fatal(1, "%0d testbench errors", error_count);
`endif
    $finish;
  endfunction

  function automatic void tb_error(string msg);
    if (errors_expected) begin
      expected_hits++;
      $display("[%0d] check fired as intended: %s", cycle, msg);
      return;
    end
    error_count++;
`ifdef VERILATOR
    // The open simulator ends the run at its first $error, so report as a message and count
    $display("%%Error: [%0d] %s", cycle, msg);
`else
    $error("[%0d] %s", cycle, msg);
`endif
    if (error_count >= error_limit) begin
      $display("FAIL: stopping after %0d errors", error_count);
      end_run();
    end
  endfunction

  function automatic void progress();
    last_progress = cycle;
  endfunction

  // Deterministic draw for failure injection, independent of the simulator seed
  function automatic int unsigned fail_hash(int unsigned seed, int unsigned a, int unsigned b);
    logic [63:0] x;
    x = {32'(seed), 32'(a)} ^ (64'(b) << 17) ^ 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 33);
    x = x * 64'hFF51_AFD7_ED55_8CCD;
    x = x ^ (x >> 33);
    x = x * 64'hC4CE_B9FE_1A85_EC53;
    x = x ^ (x >> 33);
    return x[31:0];
  endfunction

  // ---------------------------------------------------------------------------
  // DRAM contents, shared by the DRAM model and the dies that move 4 KiB units to and from it.
  // After a power cut every beat not written since reads as a pattern of its own address.
  localparam int unsigned UnitBeats = 4096 / (AxiDataWidth / 8);

  logic [AxiDataWidth-1:0] dram_mem[longint unsigned];
  bit dram_lost = 0;

  function automatic logic [AxiDataWidth-1:0] dram_garbage(longint unsigned addr);
    logic [AxiDataWidth-1:0] beat;
    for (int w = 0; w < AxiDataWidth / 32; w++) beat[w*32+:32] = {12'hDEA, 4'(w), 16'(addr >> 5)};
    return beat;
  endfunction

  function automatic logic [AxiDataWidth-1:0] dram_peek(longint unsigned addr);
    longint unsigned key = addr >> 5;
    if (dram_mem.exists(key)) return dram_mem[key];
    return dram_lost ? dram_garbage(addr) : '0;
  endfunction

  function automatic void dram_poke(longint unsigned addr, logic [AxiDataWidth-1:0] data);
    dram_mem[addr>>5] = data;
  endfunction

  function automatic void dram_power_cut();
    dram_mem.delete();
    dram_lost = 1;
  endfunction

  function automatic logic [31:0] make_ppa(int unsigned block, int unsigned page, int unsigned die,
                                           int unsigned plane, int unsigned unit);
    ppa_fields_t f;
    f.block = BlockWidth'(block);
    f.page = PageWidth'(page);
    f.die = DieWidth'(die);
    f.plane = PlaneWidth'(plane);
    f.unit = UnitWidth'(unit);
    return f;
  endfunction

endpackage
