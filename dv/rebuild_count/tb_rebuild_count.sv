// Recount bench: random maps and directories, counts checked against an independent tally.
module tb_rebuild_count;

  logic clk;
  logic rst_n;
  int unsigned failures[2];
  bit finished[2];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // One window holds a quarter of the blocks and the other all of them
  tb_rebuild_count_harness #(
      .WINDOW(32),
      .NAME  ("four passes")
  ) u_four (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[0]),
      .failures(failures[0])
  );

  tb_rebuild_count_harness #(
      .WINDOW(4096),
      .NAME  ("one pass")
  ) u_one (
      .clk     (clk),
      .rst_n   (rst_n),
      .finished(finished[1]),
      .failures(failures[1])
  );

  initial begin
    wait (finished[0] && finished[1]);
    if (failures[0] == 0 && failures[1] == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", failures[0] + failures[1]);
    end
    $finish;
  end

endmodule

module tb_rebuild_count_harness
  import mm_pkg::*;
#(
    parameter int unsigned WINDOW = 32,
    parameter string NAME = ""
) (
    input  logic        clk,
    input  logic        rst_n,
    output bit          finished,
    output int unsigned failures
);

  localparam int unsigned CHANNELS = 4;
  localparam int unsigned WAYS = 1;
  localparam int unsigned PLANES = 2;
  localparam int unsigned PAGES_PER_BLOCK = 64;
  localparam int unsigned SUPERBLOCKS = 16;
  localparam int unsigned LOGICAL_PAGES = 8128;
  localparam int unsigned DIES = CHANNELS * WAYS;
  localparam int unsigned BLOCKS = SUPERBLOCKS * DIES * PLANES;
  localparam int unsigned SLOTS_PER_BLOCK = PAGES_PER_BLOCK * 4;
  localparam int unsigned SLOTS = BLOCKS * SLOTS_PER_BLOCK;
  localparam int unsigned MAP_PAGES = (LOGICAL_PAGES + 4095) / 4096;
  localparam int unsigned PASSES = (WINDOW < BLOCKS) ? BLOCKS / WINDOW : 1;
  localparam longint unsigned DIR_BASE = 64'h01_0000_0000;
  localparam longint unsigned BLK_BASE = 64'h02_0000_0000;
  localparam longint unsigned TOKEN_BASE = 64'h03_0000_0000;
  localparam int unsigned SLOTS_PER_SB = SLOTS_PER_BLOCK * DIES * PLANES;
  localparam int unsigned SLOT_BITS = $clog2(SLOTS_PER_SB);

  // A superblock that the replay erased, whose erase only started, or that it erased and saw
  // opened again
  typedef enum {
    ROLE_LIVE,
    ROLE_SCANNED,
    ROLE_ERASED,
    ROLE_ERASING,
    ROLE_REUSED
  } role_e;

  logic start;
  logic busy;
  logic done;
  logic facts_done;
  logic sb_read_valid;
  sb_t sb_read;
  rebuild_sb_t sb_state;
  logic sb_erased;
  logic xlt_req_valid;
  logic xlt_req_ready;
  xlt_req_t xlt_req;
  logic xlt_rsp_valid;
  xlt_rsp_t xlt_rsp;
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
  int unsigned fill_percent;
  int unsigned full_blocks;  // blocks whose every slot is mapped
  int unsigned reuse_percent;  // superblocks erased in the replay, half of them opened again

  // MODEL
  int unsigned errors = 0;
  int unsigned expected_count[BLOCKS];
  logic [52:0] kept_fields[BLOCKS];
  longint unsigned mapped;
  longint unsigned counted;  // mapped entries that the recount must count
  longint unsigned left_out;
  role_e role[SUPERBLOCKS];
  rebuild_sb_t replay_state[SUPERBLOCKS];
  int unsigned scan_index[SUPERBLOCKS];
  int unsigned sb_reads;
  int unsigned facts_pulses;
  longint unsigned directory_copies;
  int unsigned done_pulses;

  mm_rebuild_count #(
      .CHANNELS       (CHANNELS),
      .WAYS           (WAYS),
      .PLANES         (PLANES),
      .PAGES_PER_BLOCK(PAGES_PER_BLOCK),
      .SUPERBLOCKS    (SUPERBLOCKS),
      .LOGICAL_PAGES  (LOGICAL_PAGES),
      .WINDOW         (WINDOW)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dir_base             (MM_DRAM_ADDR_W'(DIR_BASE)),
      .blk_base             (MM_DRAM_ADDR_W'(BLK_BASE)),
      .token_base           (MM_DRAM_ADDR_W'(TOKEN_BASE)),
      .start                (start),
      .busy                 (busy),
      .done                 (done),
      .facts_done           (facts_done),
      .sb_read_valid        (sb_read_valid),
      .sb_read              (sb_read),
      .sb_state             (sb_state),
      .sb_erased            (sb_erased),
      .rebuild_xlt_req_valid(xlt_req_valid),
      .rebuild_xlt_req_ready(xlt_req_ready),
      .rebuild_xlt_req      (xlt_req),
      .xlt_rebuild_rsp_valid(xlt_rsp_valid),
      .xlt_rebuild_rsp      (xlt_rsp),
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

  tb_rebuild_xlt u_xlt (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(xlt_req_valid),
      .req_ready(xlt_req_ready),
      .req      (xlt_req),
      .rsp_valid(xlt_rsp_valid),
      .rsp      (xlt_rsp)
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

  function automatic void fail(string message);
    $error("%s: %s", NAME, message);
    errors++;
  endfunction

  // PPA FIELDS
  // Slot, plane, die, page and superblock from the least significant bit up. Block b is
  // superblock b / 8, die (b / 2) mod 4 and plane b mod 2.
  function automatic ppa_t slot_ppa(int unsigned slot);
    int unsigned block = slot / SLOTS_PER_BLOCK;
    int unsigned offset = slot % SLOTS_PER_BLOCK;
    int unsigned page = offset / 4;
    int unsigned superblock = block / (DIES * PLANES);
    int unsigned die = (block / PLANES) % DIES;
    int unsigned plane = block % PLANES;
    return ppa_t'(((((superblock * PAGES_PER_BLOCK + page) * DIES + die) * PLANES + plane) * 4) +
                  offset % 4);
  endfunction

  // APPLIER MODEL
  // The state and erase mark of a superblock follow its read by one cycle
  function automatic rebuild_sb_t state_of(int unsigned sb);
    rebuild_sb_t state = '0;
    state.scan = role[sb] != ROLE_LIVE && ($urandom % 2 == 0 || role[sb] != ROLE_ERASED);
    unique case (role[sb])
      ROLE_ERASED: state.state = ($urandom % 4 == 0) ? RB_SB_RETIRED : RB_SB_FREE;
      ROLE_ERASING: state.state = RB_SB_ERASING;
      ROLE_REUSED: begin
        state.state  = ($urandom % 2) ? RB_SB_OPEN : RB_SB_CLOSED;
        state.stream = stream_e'($urandom % 3);
      end
      default: state.state = ($urandom % 2) ? RB_SB_CLOSED : RB_SB_NONE;
    endcase
    return state;
  endfunction

  always_ff @(posedge clk) begin
    if (sb_read_valid) begin
      sb_state  <= replay_state[sb_read];
      sb_erased <= role[sb_read] inside {ROLE_ERASED, ROLE_REUSED};
      sb_reads++;
      if (int'(sb_read) >= SUPERBLOCKS) fail($sformatf("read of superblock %0d", sb_read));
    end
    if (rst_n && facts_done) facts_pulses++;
  end

  function automatic void poke_token(int unsigned slot, fs_status_e status, token_t token);
    int unsigned sb = slot / SLOTS_PER_SB;
    longint unsigned address = TOKEN_BASE + ((longint'(scan_index[sb]) << SLOT_BITS) |
                                             int'(slot_ppa(slot)) % SLOTS_PER_SB) * 16;
    logic [255:0] line = u_dram.peek(address & ~64'd31);
    logic [127:0] entry = '0;
    entry[$bits(token_t)-1:0] = token;
    entry[$bits(token_t)+:3] = status;
    line[(address%32)*8+:128] = entry;
    u_dram.poke(address & ~64'd31, line);
  endfunction

  // An entry in a superblock erased in the replay is never counted, and one in a superblock opened
  // again only when its slot holds a token of its LPN, or cannot be read once the superblock was
  // closed again
  function automatic void map_entry(lpn_t lpn, int unsigned slot);
    int unsigned sb = slot / SLOTS_PER_SB;
    bit counts = role[sb] inside {ROLE_LIVE, ROLE_SCANNED};
    u_xlt.map[lpn] = '{wb: 1'b0, value: slot_ppa(slot)};
    mapped++;
    if (role[sb] == ROLE_REUSED) begin
      int unsigned pick = $urandom % 6;
      token_t token = '{kind: TOKEN_DATA, id: lpn, version: version_t'($urandom)};
      unique case (pick)
        0, 1: counts = 1;
        5: counts = replay_state[sb].state == RB_SB_CLOSED;
        2: token.id = lpn + 1 + $urandom % 100;
        3: token.kind = TOKEN_PAD;
        default: ;
      endcase
      poke_token(slot, pick == 4 ? FS_ERASED : pick == 5 ? FS_UNCORRECTABLE : FS_OK, token);
    end
    if (counts) begin
      expected_count[slot/SLOTS_PER_BLOCK]++;
      counted++;
    end else begin
      left_out++;
    end
  endfunction

  function automatic longint unsigned line_address(int unsigned block);
    return BLK_BASE + (block / 4) * 32;
  endfunction

  function automatic logic [63:0] table_entry(int unsigned block);
    logic [255:0] line = u_dram.peek(line_address(block));
    return line[(block%4)*64+:64];
  endfunction

  // ROUND SETUP
  // Slots are shuffled and dealt out, so that no two map entries and no directory copy share a
  // slot. A directory copy takes the four slots of one plane page.
  task automatic setup_round();
    int unsigned order[$];
    int unsigned next = 0;
    bit used[int unsigned];
    int unsigned scanned = 0;
    foreach (expected_count[block]) expected_count[block] = 0;
    mapped = 0;
    counted = 0;
    left_out = 0;
    for (int unsigned sb = 0; sb < SUPERBLOCKS; sb++) begin
      int unsigned pick = $urandom % 100;
      if (pick < reuse_percent / 2) role[sb] = ROLE_REUSED;
      else if (pick < reuse_percent * 3 / 4) role[sb] = ROLE_ERASED;
      else if (pick < reuse_percent) role[sb] = ROLE_ERASING;
      else role[sb] = ($urandom % 2) ? ROLE_SCANNED : ROLE_LIVE;
      replay_state[sb] = state_of(sb);
      scan_index[sb] = scanned;
      if (replay_state[sb].scan) scanned++;
    end

    // The token table of a superblock opened again holds tokens of other LPNs, so that a read of
    // the wrong entry does not count
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (role[slot/SLOTS_PER_SB] == ROLE_REUSED) begin
        poke_token(slot, FS_OK, '{kind: TOKEN_DATA, id: lpn_t'(LOGICAL_PAGES + slot),
                                  version: version_t'($urandom)});
      end
    end
    directory_copies = 0;
    u_xlt.map.delete();
    u_xlt.lookups_of.delete();
    for (int unsigned slot = 0; slot < SLOTS; slot++) order.push_back(slot);
    order.shuffle();

    // Directory
    for (int unsigned page = 0; page < MAP_PAGES; page++) begin
      logic [255:0] line;
      logic [31:0] value;
      int unsigned pick = $urandom % 10;
      if (pick < 7) begin
        int unsigned first = order[next++] & ~32'd3;
        while (used.exists(first)) first = order[next++] & ~32'd3;
        for (int unsigned slot = first; slot < first + 4; slot++) used[slot] = 1;
        value = 32'(slot_ppa(first));
        expected_count[first/SLOTS_PER_BLOCK] += 4;
        directory_copies++;
      end else if (pick < 9) begin
        value = 32'h7FFF_FFFF;
      end else begin
        value = 32'h7FFF_FFFE;
      end
      line = u_dram.peek(DIR_BASE + (page / 8) * 32);
      line[(page%8)*32+:32] = value;
      u_dram.poke(DIR_BASE + (page / 8) * 32, line);
    end

    // Full blocks first, then a random fill
    for (int unsigned count = 0; count < full_blocks; count++) begin
      int unsigned block = $urandom % BLOCKS;
      for (
          int unsigned slot = block * SLOTS_PER_BLOCK; slot < (block + 1) * SLOTS_PER_BLOCK; slot++
      ) begin
        if (!used.exists(slot)) begin
          lpn_t lpn;
          used[slot] = 1;
          do lpn = lpn_t'($urandom % LOGICAL_PAGES); while (u_xlt.map.exists(lpn));
          map_entry(lpn, slot);
          if (mapped >= LOGICAL_PAGES * 3 / 4) break;
        end
      end
    end
    for (int unsigned lpn = 0; lpn < LOGICAL_PAGES; lpn++) begin
      int unsigned pick = $urandom % 100;
      if (u_xlt.map.exists(lpn_t'(lpn))) continue;
      if (pick < fill_percent) begin
        int unsigned slot;
        while (next < order.size() && used.exists(order[next])) next++;
        if (next >= order.size()) continue;
        slot = order[next++];
        used[slot] = 1;
        map_entry(lpn_t'(lpn), slot);
      end else if (pick < fill_percent + 5) begin
        u_xlt.map[lpn_t'(lpn)] = MM_ENTRY_UNC;
      end else if (pick < fill_percent + 10) begin
        u_xlt.map[lpn_t'(lpn)] = '{wb: 1'b1, value: ppa_t'($urandom % 4096)};
      end
    end

    // Old block-table contents, counts included
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      logic [255:0] line = u_dram.peek(line_address(block));
      logic [ 63:0] entry = {$urandom, $urandom};
      line[(block%4)*64+:64] = entry;
      kept_fields[block] = entry[52:0];
      u_dram.poke(line_address(block), line);
    end
  endtask

  task automatic check_round(int unsigned round);
    longint unsigned total = 0;
    for (int unsigned block = 0; block < BLOCKS; block++) begin
      logic [63:0] entry = table_entry(block);
      total += entry[63:53];
      if (entry[63:53] != expected_count[block]) begin
        fail($sformatf(
             "round %0d: block %0d counts %0d, expected %0d",
             round,
             block,
             entry[63:53],
             expected_count[block]
             ));
      end
      if (entry[52:0] != kept_fields[block]) begin
        fail($sformatf(
             "round %0d: block %0d fields %h changed to %h",
             round,
             block,
             kept_fields[block],
             entry[52:0]
             ));
      end
    end
    if (total != counted + 4 * directory_copies) begin
      fail($sformatf(
           "round %0d: counts sum to %0d, expected %0d counted slots and %0d copies",
           round,
           total,
           counted,
           directory_copies
           ));
    end
    if (sb_reads != SUPERBLOCKS || facts_pulses != 1) begin
      fail($sformatf(
           "round %0d: %0d superblock reads and %0d facts pulses", round, sb_reads, facts_pulses));
    end
    for (int unsigned lpn = 0; lpn < LOGICAL_PAGES; lpn++) begin
      int unsigned seen = u_xlt.lookups_of.exists(lpn_t'(lpn)) ? u_xlt.lookups_of[lpn_t'(lpn)] : 0;
      if (seen != PASSES) begin
        fail($sformatf(
             "round %0d: LPN %0d looked up %0d times in %0d passes", round, lpn, seen, PASSES));
        break;
      end
    end
    $display("%s round %0d: %0d mapped, %0d left out, %0d copies, %0d passes, %0d lookups in flight at most",
             NAME, round, mapped, left_out, directory_copies, PASSES, u_xlt.in_flight_max);
  endtask

  // WRITE WATCH
  // Every write must land on a block-table line.
  always @(posedge clk) begin
    if (rst_n && aw_valid && aw_ready) begin
      if (aw.addr < BLK_BASE || aw.addr >= BLK_BASE + BLOCKS * 8) begin
        fail($sformatf("write to 0x%0h outside the block table", aw.addr));
      end
    end
    if (rst_n && done) done_pulses++;
  end

  initial begin
    longint unsigned limit;
    failures = 0;
    finished = 0;
    start = 1'b0;
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 2;
    if (!$value$plusargs("fill=%d", fill_percent)) fill_percent = 60;
    if (!$value$plusargs("full_blocks=%d", full_blocks)) full_blocks = 0;
    if (!$value$plusargs("reuse=%d", reuse_percent)) reuse_percent = 0;
    if (!$value$plusargs("xlt_ready=%d", u_xlt.ready_percent)) u_xlt.ready_percent = 100;
    if (!$value$plusargs("xlt_latency=%d", u_xlt.latency_max)) u_xlt.latency_max = 60;
    if (!$value$plusargs("ar_ready=%d", u_dram.ar_ready_percent)) u_dram.ar_ready_percent = 100;
    if (!$value$plusargs("aw_ready=%d", u_dram.aw_ready_percent)) u_dram.aw_ready_percent = 100;
    if (!$value$plusargs("w_ready=%d", u_dram.w_ready_percent)) u_dram.w_ready_percent = 100;
    if (!$value$plusargs("r_gap=%d", u_dram.r_gap_percent)) u_dram.r_gap_percent = 0;
    process::self().srandom(seed + WINDOW);
    wait (rst_n);
    for (int unsigned round = 0; round < rounds; round++) begin
      setup_round();
      done_pulses = 0;
      sb_reads = 0;
      facts_pulses = 0;
      @(posedge clk);
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      limit = 40 * longint'(LOGICAL_PAGES) * PASSES + 100000;
      for (longint unsigned cycle = 0; cycle < limit; cycle++) begin
        @(posedge clk);
        if (done_pulses > 0 && !busy) break;
      end
      repeat (5) @(posedge clk);
      if (done_pulses != 1) fail($sformatf("round %0d: %0d done pulses", round, done_pulses));
      if (busy) fail($sformatf("round %0d: still busy", round));
      if (!u_dram.quiet() || !u_xlt.quiet()) fail($sformatf("round %0d: traffic left", round));
      check_round(round);
    end
    failures = errors + u_xlt.errors + u_dram.errors + u_dut.u_chk.failures;
    $display("%s %s: %0d errors", test, NAME, failures);
    finished = 1;
  end

endmodule
