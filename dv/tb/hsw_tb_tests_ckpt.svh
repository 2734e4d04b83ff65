// Checkpoint tests of the top-level testbench, included inside hsw_tb_top after the power-cut tests

  task automatic read_ckpt(output int unsigned count, output bit busy, output longint unsigned last_c,
                           output int unsigned generation);
    logic [31:0] st;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] gen;
    reg_read(RegCkptStatus, st);
    reg_read(RegLastCLo, lo);
    reg_read(RegLastCHi, hi);
    reg_read(RegAnchorGen, gen);
    count = st[31:16];
    busy = st[0];
    last_c = {hi, lo};
    generation = gen;
  endtask

  task automatic wait_ckpt_idle(input string what);
    int unsigned count;
    bit busy;
    longint unsigned last_c;
    int unsigned generation;
    longint unsigned start = cycle;
    do begin
      repeat (256) @(posedge clk_i);
      read_ckpt(count, busy, last_c, generation);
      if (cycle - start > 64'(watchdog_cycles) * 8) begin
        tb_error($sformatf("%s: checkpoint still busy after %0d cycles", what, cycle - start));
        return;
      end
    end while (busy);
  endtask

  // Periodic and requested checkpoints while the host keeps writing, then the usual read-back of every LBA
  task automatic test_ckpt_traffic();
    int unsigned count0;
    int unsigned count;
    int unsigned gen0;
    int unsigned generation;
    bit busy;
    longint unsigned last_c0;
    longint unsigned last_c;
    longint unsigned seq;
    logic [31:0] lo;
    logic [31:0] hi;
    longint unsigned host_done;

    bring_up();
    read_ckpt(count0, busy, last_c0, gen0);
    reg_write(RegCkptInterval, 32'd400);
    reg_write(RegCkptCtrl, 32'h2);
    random_traffic(num_cmds / 2, geo_lba_count, 50, 35, 5, 3, 5, 64);

    // A request while traffic runs, which may land on a periodic checkpoint and then runs after it
    reg_write(RegCkptCtrl, 32'h3);
    random_traffic(num_cmds / 2, geo_lba_count, 50, 35, 5, 3, 5, 64);
    wait_idle("checkpoint traffic");
    reg_write(RegCkptCtrl, 32'h0);
    wait_ckpt_idle("checkpoint traffic");

    read_ckpt(count, busy, last_c, generation);
    reg_read(RegSeqLo, lo);
    reg_read(RegSeqHi, hi);
    seq = {hi, lo};
    $display("checkpoints: %0d completed (from %0d), LAST_C %0d, ANCHOR_GEN %0d, SEQ %0d", count, count0, last_c,
             generation, seq);
    if (count - count0 < 2)
      tb_error($sformatf("checkpoints: %0d completed under traffic, expected at least 2", count - count0));
    if (generation != gen0 + (count - count0))
      tb_error($sformatf("checkpoints: ANCHOR_GEN %0d after %0d checkpoints from %0d", generation, count - count0,
                         gen0));
    if (last_c <= last_c0 || last_c > seq)
      tb_error($sformatf("checkpoints: LAST_C %0d outside (%0d, %0d]", last_c, last_c0, seq));
  endtask
