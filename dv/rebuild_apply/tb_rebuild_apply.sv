// Replay-applier bench: random events checked against a model of their effect.
module tb_rebuild_apply
  import mm_pkg::*;
  import tb_rebuild_ref_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned WAYS = 2,
    parameter int unsigned PLANES = 2,
    parameter int unsigned SUPERBLOCKS = 16
);

  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned BLOCKS = SUPERBLOCKS * DIES * PLANES;

  logic clk;
  logic rst_n;
  logic clear;
  logic cleared;
  logic image_valid;
  sb_t image_sb;
  logic idle;
  journal_seq_t trim_count;
  logic event_valid;
  logic event_ready;
  rebuild_event_t event_in;
  logic scan_valid;
  logic scan_ready;
  sb_t scan_sb;
  logic sb_read_valid;
  sb_t sb_read;
  rebuild_sb_t sb_state;
  logic sb_erased;
  logic ar_valid;
  logic ar_ready;
  dram_a_t ar;
  logic r_valid;
  dram_r_t r;
  logic aw_valid;
  logic aw_ready;
  dram_a_t aw;
  logic w_valid;
  logic w_ready;
  dram_w_t w;
  logic b_valid;
  dram_b_t b;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned rounds;
  int unsigned events_per_round;
  int unsigned valid_percent;
  int unsigned map_pages;  // directory entries the deltas touch
  int unsigned superblocks_used;  // superblocks the block events touch
  int unsigned weight[14];
  real min_rate;

  // MODEL
  apply_model reference;
  rebuild_event_t round_events[$];
  sb_t round_scans[$];
  bit twice;  // replay every round a second time over its own result
  int unsigned replayed_twice;
  rebuild_event_t events[$];
  sb_t scans[$];

  int unsigned errors = 0;
  longint unsigned checked_lines = 0;
  longint unsigned checked_events = 0;
  int unsigned kind_seen[14];
  longint unsigned first_take;
  longint unsigned last_take;
  longint unsigned taken;

  mm_rebuild_apply #(
      .CHANNELS   (CHANNELS),
      .WAYS       (WAYS),
      .PLANES     (PLANES),
      .SUPERBLOCKS(SUPERBLOCKS)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (MM_DRAM_ADDR_W'(DIR_BASE)),
      .blk_base             (MM_DRAM_ADDR_W'(BLK_BASE)),
      .rebuild_base         (MM_DRAM_ADDR_W'(REBUILD_BASE)),
      .clear                (clear),
      .cleared              (cleared),
      .image_valid          (image_valid),
      .image_sb             (image_sb),
      .idle                 (idle),
      .trim_count           (trim_count),
      .event_valid          (event_valid),
      .event_ready          (event_ready),
      .event_in             (event_in),
      .scan_valid           (scan_valid),
      .scan_ready           (scan_ready),
      .scan_sb              (scan_sb),
      .sb_read_valid        (sb_read_valid),
      .sb_read              (sb_read),
      .sb_state             (sb_state),
      .sb_erased            (sb_erased),
      .rebuild_dram_ar_valid(ar_valid),
      .rebuild_dram_ar_ready(ar_ready),
      .rebuild_dram_ar      (ar),
      .dram_rebuild_r_valid (r_valid),
      .dram_rebuild_r       (r),
      .rebuild_dram_aw_valid(aw_valid),
      .rebuild_dram_aw_ready(aw_ready),
      .rebuild_dram_aw      (aw),
      .rebuild_dram_w_valid (w_valid),
      .rebuild_dram_w_ready (w_ready),
      .rebuild_dram_w       (w),
      .dram_rebuild_b_valid (b_valid),
      .dram_rebuild_b       (b)
  );

  tb_rebuild_dram u_dram (
      .clk     (clk),
      .rst_n   (rst_n),
      .ar_valid(ar_valid),
      .ar_ready(ar_ready),
      .ar      (ar),
      .r_valid (r_valid),
      .r       (r),
      .aw_valid(aw_valid),
      .aw_ready(aw_ready),
      .aw      (aw),
      .w_valid (w_valid),
      .w_ready (w_ready),
      .w       (w),
      .b_valid (b_valid),
      .b       (b)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  // BASE CONTENT
  // Each superblock carries one erase count in all its entries, as the format and erases leave it.
  function automatic void fill_base();
    u_dram.memory.delete();
    reference.clear();
    for (int unsigned line = 0; line < (map_pages + 7) / 8; line++) begin
      logic [MM_DRAM_DATA_W-1:0] data;
      for (int word = 0; word < 8; word++) data[word*32+:32] = {1'b0, 31'($urandom)};
      u_dram.poke(DIR_BASE + line * 32, data);
      reference.lines[DIR_BASE+line*32] = data;
    end
    reference.fill_block_table(superblocks_used);
    foreach (reference.lines[address]) u_dram.poke(address, reference.lines[address]);
  endfunction

  // RANDOM EVENTS
  function automatic int unsigned pick_kind();
    int unsigned total = 0;
    int unsigned choice;
    foreach (weight[kind]) total += weight[kind];
    choice = $urandom % total;
    foreach (weight[kind]) begin
      if (choice < weight[kind]) return kind;
      choice -= weight[kind];
    end
    return JR_DIR_DELTA;
  endfunction

  function automatic rebuild_event_t random_event(int unsigned seq);
    rebuild_event_t item;
    logic [95:0] payload;
    int unsigned sb = $urandom % superblocks_used;
    payload   = {$urandom, $urandom, $urandom};
    item.kind = journal_kind_e'(pick_kind());
    item.seq  = journal_seq_t'(seq);
    unique case (item.kind)
      JR_DIR_DELTA: begin
        payload = '0;
        payload[49:31] = 19'($urandom % map_pages);
        payload[30:0] = 31'($urandom);
      end
      JR_MAP_LOST: begin
        payload = '0;
        payload[79] = 1'b1;
        payload[78:48] = 31'($urandom % map_pages);
        payload[47:0] = {$urandom, $urandom};
      end
      JR_REMAP: begin
        payload = '0;
        payload[58:47] = 12'(sb);
        payload[46:39] = 8'($urandom % DIES);
        payload[38:37] = 2'($urandom % PLANES);
        payload[36:34] = 3'd1;
        payload[33:26] = ($urandom % 3 == 0) ? 8'd0 : 8'(1 + $urandom % 255);
        payload[25:13] = 13'(SUPERBLOCKS + $urandom % 2000);
        payload[12:0] = ($urandom % 2 == 0) ? 13'(sb) : 13'(SUPERBLOCKS + $urandom % 2000);
      end
      JR_SB_OPEN, JR_SB_CLOSE, JR_SB_ERASE, JR_SB_RETIRE, JR_SB_ERASE_START: begin
        payload = '0;
        payload[11:0] = 12'(sb);
        if (item.kind != JR_SB_RETIRE) payload[13:12] = 2'($urandom % 4);
        if (item.kind == JR_SB_ERASE) payload[13:12] = 2'd0;
        if (item.kind == JR_SB_ERASE) payload[14] = 1'($urandom % 2);
        if (item.kind == JR_SB_ERASE) payload[31:16] = 16'($urandom);
        // A checkpoint superblock carries the flag and stream 0
        if ((item.kind == JR_SB_OPEN || item.kind == JR_SB_CLOSE) && $urandom % 4 == 0) begin
          payload[15] = 1'b1;
          payload[13:12] = 2'd0;
        end
      end
      default: begin
      end
    endcase
    item.payload = payload;
    return item;
  endfunction

  // DRIVERS
  always @(posedge clk) begin
    if (rst_n && event_valid && event_ready) begin
      if (taken == 0) first_take = u_dram.now;
      last_take = u_dram.now;
      taken++;
      void'(events.pop_front());
    end
    if (rst_n && scan_valid && scan_ready) begin
      if ($test$plusargs("trace")) $display("scan %0d", scan_sb);
      void'(scans.pop_front());
    end
    if (events.size() > 0 && (($urandom % 100) < valid_percent ||
                              (event_valid && !event_ready))) begin
      event_valid <= 1'b1;
      event_in <= (event_valid && event_ready) ? ((events.size() > 0) ? events[0] : '0) : events[0];
    end else begin
      event_valid <= 1'b0;
    end
    if (scans.size() > 0 && ($urandom % 100) < valid_percent) begin
      scan_valid <= 1'b1;
      scan_sb <= scans[0];
    end else if (!(scan_valid && !scan_ready)) begin
      scan_valid <= 1'b0;
    end
  end

  // ONE ROUND
  task automatic run_round(int unsigned round);
    int unsigned count;
    fill_base();
    round_events.delete();
    round_scans.delete();
    count = events_per_round / 2 + $urandom % (events_per_round / 2 + 1);
    for (int unsigned index = 0; index < count; index++) begin
      rebuild_event_t item = random_event(index);
      round_events.push_back(item);
      kind_seen[item.kind]++;
      reference.apply(item);
    end
    for (int unsigned index = 0; index < count / 16; index++) begin
      sb_t sb = sb_t'($urandom % SUPERBLOCKS);
      round_scans.push_back(sb);
      reference.states[sb].scan = 1'b1;
    end
    replay(round);

    // The DRAM now holds every change of the round, and a second replay must leave it as it is
    if (twice) begin
      reference.trims.delete();
      foreach (round_events[index]) begin
        if (round_events[index].kind inside {JR_TRIM, JR_UNC, JR_MAP_LOST}) begin
          reference.trims.push_back(
              {8'd0, round_events[index].kind, round_events[index].seq, round_events[index].payload
              });
        end
      end
      replay(round);
      replayed_twice++;
    end
  endtask

  // DR-21: block B serves from spare s1 with switch page 0 when its superblock is erased. The
  // superblock is reopened and page 100 of B fails, so B becomes (s1, s2, 100). The base already
  // holds that entry and the new erase count, as an image taken across the change would.
  task automatic run_remap_over_image(int unsigned round);
    int unsigned sb = $urandom % superblocks_used;
    int unsigned die = $urandom % DIES;
    int unsigned plane = $urandom % PLANES;
    longint unsigned block = (longint'(sb) * DIES + die) * PLANES + plane;
    int unsigned old_block = 700 + $urandom % 100;
    int unsigned spare_one = SUPERBLOCKS + 1 + $urandom % 500;
    int unsigned spare_two = spare_one + 1 + $urandom % 500;
    int unsigned erases = 1 + $urandom % 60000;
    logic [36:0] remap_map = {3'd1, 8'd100, 13'(spare_two), 13'(spare_one)};
    logic [95:0] payload;
    logic [63:0] entry;
    fill_base();
    round_events.delete();
    round_scans.delete();
    for (int unsigned other = sb * DIES * PLANES; other < (sb + 1) * DIES * PLANES; other++) begin
      entry = reference.read(reference.block_address(other), 8);
      entry[52:37] = 16'(erases);
      reference.write(reference.block_address(other), 8, 128'(entry));
    end
    entry = reference.read(reference.block_address(block), 8);
    entry[36:0] = remap_map;
    reference.write(reference.block_address(block), 8, 128'(entry));
    foreach (reference.lines[address]) u_dram.poke(address, reference.lines[address]);

    payload = '0;
    payload[31:16] = 16'(erases);
    payload[11:0] = 12'(sb);
    round_events.push_back('{kind: JR_SB_ERASE, seq: 0, payload: payload});
    payload = '0;
    payload[13:12] = 2'd2;
    payload[11:0] = 12'(sb);
    round_events.push_back('{kind: JR_SB_OPEN, seq: 1, payload: payload});
    payload = '0;
    payload[58:47] = 12'(sb);
    payload[46:39] = 8'(die);
    payload[38:37] = 2'(plane);
    payload[36:0] = remap_map;
    round_events.push_back('{kind: JR_REMAP, seq: 2, payload: payload});
    foreach (round_events[index]) begin
      kind_seen[round_events[index].kind]++;
      reference.apply(round_events[index]);
    end
    replay(round);

    // Checked against the entry the remap made, apart from the model
    entry = u_dram.peek(reference.block_address(block) - reference.block_address(block) % 32) >>
        ((reference.block_address(block) % 32) * 8);
    if (entry[36:0] !== remap_map || entry[12:0] !== 13'(spare_one)) begin
      fail($sformatf(
           "round %0d: block %0d holds %h after the replay, expected fields %h",
           round,
           block,
           entry[36:0],
           remap_map
           ));
    end
    if (entry[52:37] !== 16'(erases)) begin
      fail($sformatf(
           "round %0d: block %0d erase count %0d, expected %0d", round, block, entry[52:37], erases
           ));
    end
  endtask

  // REPLAY OF THE ROUND
  task automatic replay(int unsigned round);
    longint unsigned limit;
    int unsigned count = round_events.size();
    @(posedge clk);
    clear <= 1'b1;
    image_valid <= $urandom % 4 != 0;
    image_sb <= sb_t'($urandom % SUPERBLOCKS);
    @(posedge clk);
    clear <= 1'b0;
    events = round_events;
    scans  = round_scans;
    taken  = 0;
    limit  = u_dram.now + 200 * longint'(count) + 20000;
    while (!(events.size() == 0 && scans.size() == 0 && !event_valid && !scan_valid && idle &&
             u_dram.quiet()) && u_dram.now < limit) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (events.size() != 0 || !idle || !u_dram.quiet()) begin
      fail(
          $sformatf(
          "round %0d: %0d events left, idle %0d after %0d cycles", round, events.size(), idle, limit
          ));
    end

    // DRAM against the model
    foreach (reference.lines[address]) begin
      if (u_dram.peek(address) !== reference.lines[address]) begin
        fail($sformatf(
             "round %0d: line 0x%0h is %h, expected %h",
             round,
             address,
             u_dram.peek(
                 address
             ),
             reference.lines[address]
             ));
      end
      checked_lines++;
    end
    foreach (u_dram.memory[address]) begin
      if (!reference.lines.exists(address))
        fail($sformatf("round %0d: write to 0x%0h", round, address));
    end
    if (int'(trim_count) != reference.trims.size()) begin
      fail($sformatf(
           "round %0d: trim count %0d, expected %0d", round, trim_count, reference.trims.size()));
    end

    // Superblock states through the read port
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      rebuild_sb_t expected;
      expected = reference.states[sb];
      expected.image = image_valid && sb == int'(image_sb);
      sb_read_valid <= 1'b1;
      sb_read <= sb_t'(sb);
      @(posedge clk);
      #1;
      if (sb_state !== expected) begin
        fail($sformatf(
             "round %0d: superblock %0d state %0d stream %0d scan %0d ckpt %0d image %0d, expected %0d %0d %0d %0d %0d",
             round,
             sb,
             sb_state.state,
             sb_state.stream,
             sb_state.scan,
             sb_state.ckpt,
             sb_state.image,
             expected.state,
             expected.stream,
             expected.scan,
             expected.ckpt,
             expected.image
             ));
      end
      if (sb_erased !== reference.erased[sb]) begin
        fail($sformatf("round %0d: superblock %0d erase mark %0d, expected %0d", round, sb,
                       sb_erased, reference.erased[sb]));
      end
    end
    sb_read_valid <= 1'b0;
    checked_events += count;
    if (taken > 1) begin
      real rate = real'(taken - 1) / real'(last_take - first_take);
      if (rate < min_rate) begin
        fail($sformatf(
             "round %0d: %0d events in %0d cycles, %f per cycle",
             round,
             taken,
             last_take - first_take,
             rate
             ));
      end
      $display("round %0d: %0d events, %0.3f per cycle, %0d trims", round, count, rate,
               reference.trims.size());
    end
  endtask

  initial begin
    reference = new(DIES, PLANES, SUPERBLOCKS);
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 5;
    if (!$value$plusargs("events=%d", events_per_round)) events_per_round = 2000;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 100;
    if (!$value$plusargs("map_pages=%d", map_pages)) map_pages = 64;
    if (!$value$plusargs("superblocks=%d", superblocks_used)) superblocks_used = SUPERBLOCKS;
    if (!$value$plusargs("min_rate=%f", min_rate)) min_rate = 0.0;
    if (!$value$plusargs("ar_ready=%d", u_dram.ar_ready_percent)) u_dram.ar_ready_percent = 100;
    if (!$value$plusargs("aw_ready=%d", u_dram.aw_ready_percent)) u_dram.aw_ready_percent = 100;
    if (!$value$plusargs("w_ready=%d", u_dram.w_ready_percent)) u_dram.w_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", u_dram.r_gap_percent)) u_dram.r_gap_percent = 0;
    if (!$value$plusargs("read_latency=%d", u_dram.read_latency)) u_dram.read_latency = 40;
    if (!$value$plusargs("write_latency=%d", u_dram.write_latency)) u_dram.write_latency = 40;
    foreach (weight[kind]) weight[kind] = 0;
    if ($test$plusargs("deltas_only")) begin
      weight[JR_DIR_DELTA] = 1;
    end else if ($test$plusargs("remap_over_image")) begin
      weight[JR_SB_ERASE] = 1;
      weight[JR_SB_OPEN] = 1;
      weight[JR_REMAP] = 1;
    end else begin
      weight[JR_TRIM] = 3;
      weight[JR_UNC] = 1;
      weight[JR_SB_OPEN] = 2;
      weight[JR_SB_CLOSE] = 2;
      weight[JR_SB_ERASE] = 1;
      weight[JR_SB_ERASE_START] = 1;
      weight[JR_SB_RETIRE] = 1;
      weight[JR_REMAP] = 3;
      weight[JR_DIR_DELTA] = 6;
      weight[JR_CKPT_START] = 1;
      weight[JR_CKPT_ROOT] = 1;
      weight[JR_MAP_LOST] = 1;
    end
    if ($value$plusargs("remap_weight=%d", weight[JR_REMAP])) begin
    end
    if ($value$plusargs("erase_weight=%d", weight[JR_SB_ERASE])) begin
    end
    if (superblocks_used > SUPERBLOCKS) superblocks_used = SUPERBLOCKS;
    process::self().srandom(seed);
    void'($urandom(seed));

    clear = 1'b0;
    image_valid = 1'b0;
    image_sb = '0;
    event_valid = 1'b0;
    event_in = '0;
    scan_valid = 1'b0;
    scan_sb = '0;
    sb_read_valid = 1'b0;
    sb_read = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    twice = $test$plusargs("twice");
    for (int unsigned round = 0; round < rounds; round++) begin
      if ($test$plusargs("remap_over_image")) run_remap_over_image(round);
      else run_round(round);
    end
    if (twice && replayed_twice != rounds)
      fail($sformatf("%0d rounds replayed twice", replayed_twice));

    foreach (weight[kind]) begin
      if (weight[kind] != 0 && kind_seen[kind] == 0) fail($sformatf("no event of kind %0d", kind));
    end
    $display("%s: %0d events, %0d lines checked, %0d reads, %0d writes", test, checked_events,
             checked_lines, u_dram.reads, u_dram.writes);
    if (errors == 0 && u_dram.errors == 0 && u_dut.u_chk.failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dram.errors + u_dut.u_chk.failures);
    end
    $finish;
  end

endmodule
