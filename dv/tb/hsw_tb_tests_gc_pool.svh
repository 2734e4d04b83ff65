  // ---------------------------------------------------------------------------
  // Small GC buffer pools under steady overwrite

  // A sequential fill, then random writes and reads over every LBA while GC runs, on a pool at or near the
  // smallest that GC_BUF_COUNT allows. Completions and copy-dones are taken at once, so only the block can stop GC.
  task automatic test_gc_pool();
    longint unsigned landed, discarded, victims;
    bring_up();
    fill_all();
    for (int i = 0; i < int'(num_cmds); i++) begin
      if ($urandom_range(99) < 85) u_host.push_write($urandom_range(geo_lba_count - 1));
      else u_host.push_read($urandom_range(geo_lba_count - 1));
      feed(48);
    end
    wait_idle("steady overwrite");
    read_stat(StatRelocLanded, landed);
    read_stat(StatRelocDiscarded, discarded);
    read_stat(StatVictims, victims);
    $display("gc_pool: %0d GC buffers, %0d victims, %0d erases, relocations landed %0d, discarded %0d, GC units programmed %0d, GC-side pad units %0d",
             gc_buf_count, victims, st_erases, landed, discarded, st_gc_units,
             st_pad_stream[StreamGc] + st_pad_stream[StreamCold]);
    if (landed == 0) tb_error("gc_pool: GC landed no relocation");
    if (st_erases == 0) tb_error("gc_pool: GC freed no superblock");
  endtask
