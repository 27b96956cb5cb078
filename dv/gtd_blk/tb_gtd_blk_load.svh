// LOAD AFTER A REBUILD
rebuild_sb_t load_replayed[SUPERBLOCKS];
bit load_probed[SUPERBLOCKS];  // every block read erased by the probe of the rebuild
int unsigned load_reads[SUPERBLOCKS];

// The replayed state returns one cycle after its read, and holds noise in every other cycle
always @(posedge clk) begin
  if (blk_rebuild_sb_read_valid) begin
    rebuild_blk_sb_state <= load_replayed[int'(blk_rebuild_sb_read)];
    rebuild_blk_sb_erased <= load_probed[int'(blk_rebuild_sb_read)];
    if (int'(blk_rebuild_sb_read) < SUPERBLOCKS) load_reads[int'(blk_rebuild_sb_read)]++;
  end else begin
    rebuild_blk_sb_state <= rebuild_sb_t'($urandom);
    rebuild_blk_sb_erased <= 1'($urandom);
  end
end

function automatic int unsigned load_bucket(int unsigned count);
  int unsigned shift = ($clog2(SB_SLOTS) > 8) ? $clog2(SB_SLOTS) - 8 : 0;
  return ((count >> shift) > 255) ? 255 : count >> shift;
endfunction

task automatic load_test();
  int unsigned load_sum[SUPERBLOCKS];
  int unsigned load_erase[SUPERBLOCKS];
  bit load_free[SUPERBLOCKS];
  bit load_closed[SUPERBLOCKS];
  bit load_held[SUPERBLOCKS];
  bit load_retired_bit[SUPERBLOCKS];
  stream_e load_stream[SUPERBLOCKS];
  bit load_remapped[SUPERBLOCKS*DIES*PLANES];
  int unsigned spares_used[DIES*PLANES];
  int unsigned image_sb = $urandom_range(SUPERBLOCKS - 1);
  int unsigned remapped_total = 0;
  int unsigned ckpt_total = 0;
  bit load_named[SUPERBLOCKS];
  logic [31:0] directory[];
  int unsigned named_total = 0;
  int unsigned summary_marks = 0;
  bit [1:0][255:0] bucket_expected;
  int unsigned free_total = 0;
  int unsigned probed_free = 0;
  int unsigned reserved = 0;
  int unsigned map_closed = 0;
  int closed_min = -1;
  int unsigned done_pulses = 0;
  int unsigned wait_limit = 40 * BLOCKS + 200_000;
  bucket_expected = '0;

  // Directory: mostly unmapped, some lost pages, and entries that name a slot of a random
  // superblock. Entries past the last map page in its line name a superblock too and must be
  // passed over.
  directory = new[(MAP_PAGES + 7) / 8 * 8];
  foreach (directory[m]) directory[m] = 32'h7FFF_FFFF;
  for (int n = 0; n < SUPERBLOCKS; n++) begin
    int unsigned m = $urandom_range(MAP_PAGES - 1);
    directory[m] = ($urandom_range(7) == 0) ? 32'h7FFF_FFFE :
        32'($urandom_range(SUPERBLOCKS - 1) * SB_SLOTS + $urandom_range(SB_SLOTS - 1) / 4 * 4);
  end
  for (int m = MAP_PAGES; m < directory.size(); m++) begin
    directory[m] = 32'($urandom_range(SUPERBLOCKS - 1) * SB_SLOTS);
  end
  for (int line = 0; line < directory.size() / 8; line++) begin
    logic [255:0] data;
    for (int e = 0; e < 8; e++) data[e*32+:32] = directory[line*8+e];
    u_blk_dram.memory[(DIR_BASE>>5)+line] = data;
  end

  // Replayed states and table contents
  for (int s = 0; s < SUPERBLOCKS; s++) begin
    int unsigned pick = $urandom_range(99);
    rebuild_sb_state_e state;
    stream_e stream = stream_e'($urandom_range(3));
    int unsigned retired_block;
    if (pick < 20) state = RB_SB_NONE;
    else if (pick < 45) state = RB_SB_FREE;
    else if (pick < 80) state = RB_SB_CLOSED;
    else if (pick < 88) state = RB_SB_OPEN;
    else if (pick < 94) state = RB_SB_ERASING;
    else state = RB_SB_RETIRED;
    if (state == RB_SB_FREE || state == RB_SB_RETIRED) stream = STREAM_HOT;
    load_replayed[s] = '{
        scan: 1'($urandom_range(1)),
        state: state,
        stream: stream,
        ckpt: (state == RB_SB_OPEN || state == RB_SB_CLOSED) && $urandom_range(9) == 0,
        image: s == int'(image_sb)
    };
    if (load_replayed[s].ckpt) ckpt_total++;
    // The probe marks only a superblock that neither the replay nor the scan names
    load_probed[s] = state == RB_SB_NONE && !load_replayed[s].scan && !load_replayed[s].image &&
        $urandom_range(1) == 0;
    load_erase[s] = $urandom_range(40);
    load_sum[s] = 0;
    load_reads[s] = 0;
    load_retired_bit[s] = $urandom_range(4) == 0;
    retired_block = $urandom_range(DIES * PLANES - 1);
    for (int b = 0; b < DIES * PLANES; b++) begin
      int unsigned block = s * DIES * PLANES + b;
      longint unsigned line = (BLK_BASE >> 5) + block / 4;
      logic [255:0] data = u_blk_dram.read_line(line);
      int unsigned valid = 0;
      int unsigned spare = 13'h1FFF;
      if (state == RB_SB_CLOSED || state == RB_SB_OPEN || state == RB_SB_ERASING ||
          (state == RB_SB_NONE && s % 2 == 1)) begin
        valid = $urandom_range((BLOCK_SLOTS > 2047) ? 2047 : BLOCK_SLOTS);
      end
      // Remapped entries, a few without a spare, and retired bits
      load_remapped[block] = $urandom_range(15) == 0;
      if (load_remapped[block]) begin
        remapped_total++;
        if ($urandom_range(7) != 0) spare = SUPERBLOCKS + $urandom_range(200);
      end
      data[(block%4)*64+:37] = '0;
      data[(block%4)*64+:13] = 13'(s);
      data[(block%4)*64+13+:13] = 13'(spare);
      data[(block%4)*64+34] = load_remapped[block];
      data[(block%4)*64+36] = load_retired_bit[s] && b == int'(retired_block);
      if (spare != 13'h1FFF && spare - SUPERBLOCKS + 1 > spares_used[b]) begin
        spares_used[b] = spare - SUPERBLOCKS + 1;
      end
      data[(block%4)*64+37+:16] = 16'(load_erase[s]);
      data[(block%4)*64+53+:11] = 11'(valid);
      u_blk_dram.memory[line] = data;
      load_sum[s] += valid;
    end

    load_named[s] = 0;
    for (int m = 0; m < MAP_PAGES; m++) begin
      if (directory[m] < 32'h7FFF_FFFE && directory[m] / SB_SLOTS == s) load_named[s] = 1;
    end

    // State rules of the load
    load_held[s] = load_replayed[s].image;
    load_free[s] = !load_held[s] && !load_retired_bit[s] &&
        (state == RB_SB_FREE || (load_probed[s] && load_sum[s] == 0));
    load_closed[s] = !load_held[s] && (state == RB_SB_CLOSED || state == RB_SB_OPEN ||
        state == RB_SB_ERASING ||
        (state == RB_SB_NONE && (load_replayed[s].scan || !load_retired_bit[s] ||
                                 load_sum[s] != 0) && !(load_probed[s] && load_sum[s] == 0)));
    load_stream[s] = (!load_closed[s] || load_replayed[s].ckpt) ? STREAM_HOT :
        (state != RB_SB_NONE) ? stream : (load_named[s] ? STREAM_MAP : STREAM_HOT);
    if (load_closed[s] && state == RB_SB_NONE && load_named[s]) named_total++;
    if (load_free[s]) free_total++;
    if (load_free[s] && state == RB_SB_NONE) probed_free++;
    if (load_closed[s]) begin
      bucket_expected[load_stream[s] == STREAM_MAP][load_bucket(load_sum[s])] = 1'b1;
      if (load_stream[s] == STREAM_MAP) begin
        map_closed++;
      end else if (closed_min < 0 || int'(load_erase[s]) < closed_min) begin
        closed_min = load_erase[s];
      end
    end
  end

  // Request and answer
  @(negedge clk);
  rebuild_blk_load = 1'b1;
  @(negedge clk);
  rebuild_blk_load = 1'b0;
  for (int unsigned c = 0; c < wait_limit && done_pulses == 0; c++) begin
    @(posedge clk);
    if (blk_rebuild_load_done) done_pulses++;
  end
  `CHECK(done_pulses == 1, ("no load done within %0d cycles", wait_limit))
  for (int c = 0; c < 200; c++) begin
    @(posedge clk);
    if (blk_rebuild_load_done) done_pulses++;
  end
  `CHECK(done_pulses == 1, ("%0d load done pulses", done_pulses))

  // Superblock state against the model
  for (int s = 0; s < SUPERBLOCKS; s++) begin
    logic [39:0] word = 40'(u_blk.u_count.u_count_ram.g_array.memory_q[s]);
    sb_info_t info = sb_info_t'(u_blk.u_pool.u_info_ram.g_array.memory_q[s]);
    `CHECK(load_reads[s] == 1, ("replayed state of superblock %0d read %0d times", s,
                                load_reads[s]))
    `CHECK(int'(word[19:0]) == load_sum[s],
           ("superblock %0d valid count %0d, expected %0d", s, word[19:0], load_sum[s]))
    `CHECK(int'(word[35:20]) == load_erase[s],
           ("superblock %0d erase count %0d in the count RAM, expected %0d", s, word[35:20],
            load_erase[s]))
    `CHECK(word[39:38] == (load_closed[s] ? 2'd1 : 2'd0),
           ("superblock %0d tracking %0d, expected closed %0d", s, word[39:38], load_closed[s]))
    `CHECK(int'(info.erase) == load_erase[s],
           ("superblock %0d erase count %0d in the pool, expected %0d", s, info.erase,
            load_erase[s]))
    if (load_held[s]) begin
      `CHECK(info.state == SB_OPEN, ("image superblock %0d has state %s", s, info.state.name()))
    end else if (load_closed[s]) begin
      `CHECK(info.state == SB_CLOSED && info.stream == load_stream[s] &&
             word[37:36] == 2'(load_stream[s]),
             ("closed superblock %0d has state %s stream %s", s, info.state.name(),
              info.stream.name()))
    end else if (load_free[s]) begin
      `CHECK(info.state == SB_FREE || info.state == SB_RESERVED,
             ("free superblock %0d has state %s", s, info.state.name()))
      if (info.state == SB_RESERVED) reserved++;
    end else begin
      `CHECK(info.state == SB_VICTIM, ("retired superblock %0d has state %s", s, info.state.name()))
    end
  end

  // Summary marks of the superblocks open at the cut
  for (int s = 0; s < SUPERBLOCKS; s++) begin
    bit expected = !load_replayed[s].image &&
        ((load_replayed[s].state == RB_SB_OPEN && !load_replayed[s].ckpt) ||
         (load_replayed[s].state == RB_SB_NONE && load_replayed[s].scan));
    logic mark = u_blk.u_erase.u_summary.g_array.memory_q[s];
    `CHECK(mark == expected, ("superblock %0d summary mark %0d, expected %0d", s, mark, expected))
    if (expected) summary_marks++;
  end
  `CHECK(summary_marks > 0, ("no superblock open at the cut was loaded"))

  // Remap bitmap and the spares counted by mm_fail
  for (int block = 0; block < SUPERBLOCKS * DIES * PLANES; block++) begin
    int unsigned groups = SUPERBLOCKS * DIES;
    int unsigned word_groups = (groups < 256 / PLANES) ? groups : 256 / PLANES;
    int unsigned group = block / PLANES;
    logic bit_set = u_blk.u_pblock.u_bitmap_ram.g_array.memory_q[group/word_groups][
        (group%word_groups)*PLANES+block%PLANES];
    `CHECK(bit_set == load_remapped[block],
           ("block %0d bitmap bit %0d, remapped %0d", block, bit_set, load_remapped[block]))
  end
  for (int p = 0; p < DIES * PLANES; p++) begin
    int unsigned used = int'(u_fail.u_spares.g_array.memory_q[p]);
    `CHECK(used == spares_used[p], ("plane %0d counts %0d spares used, expected %0d", p, used,
                                   spares_used[p]))
  end

  // Pool, reserves and buckets
  `CHECK(reserved == ((free_total < 2) ? free_total : 2),
         ("%0d reserves filled from %0d free superblocks", reserved, free_total))
  `CHECK(int'(blk_sched_free_count) == free_total - reserved,
         ("free count %0d, expected %0d", blk_sched_free_count, free_total - reserved))
  `CHECK(int'(blk_gc_status.map_closed) == map_closed,
         ("%0d closed map superblocks reported, expected %0d", blk_gc_status.map_closed, map_closed))
  `CHECK(blk_gc_status.closed_any == (closed_min >= 0), ("closed data flag wrong"))
  if (closed_min >= 0) begin
    `CHECK(int'(blk_gc_status.closed_min) == closed_min,
           ("lowest erase count of closed data %0d, expected %0d", blk_gc_status.closed_min,
            closed_min))
  end
  for (int m = 0; m < 2; m++) begin
    for (int b = 0; b < 256; b++) begin
      `CHECK(u_blk.u_bucket.valid_nonempty_q[m][b] == bucket_expected[m][b],
             ("valid-count bucket %0d of %s superblocks nonempty %0d, expected %0d", b,
              (m != 0) ? "map" : "data", u_blk.u_bucket.valid_nonempty_q[m][b],
              bucket_expected[m][b]))
    end
  end
  $display("load: %0d free (%0d found by the probe), %0d reserved, %0d closed map (%0d from the directory), %0d remapped, %0d checkpoint, %0d summary marks, %0d cycles",
           free_total, probed_free, reserved, map_closed, named_total, remapped_total, ckpt_total,
           summary_marks, cycle);
  `CHECK(named_total > 0, ("no unnamed superblock was found in the directory"))
endtask
