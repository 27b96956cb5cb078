// Failure handling: program and erase fails sent to mm_fail, scored against a model of the spares
// of each plane and of the block-table entries. Included in the harness, so it shares its model.

// FAIL MODEL
typedef struct {
  fail_prog_t event_data;
  bit erase;
  logic [3:0] planes_left;
  logic [3:0] spared;
  logic [3:0] skipped;
  longint unsigned arrival;  // cycle its valid was driven
} fail_pending_t;

int unsigned spares_used[int unsigned];  // by die * PLANES + plane
bit retire_mark[SUPERBLOCKS];
bit entry_retired[int unsigned];  // blocks whose entry holds the retired state
bit summary_mark[SUPERBLOCKS];
fail_prog_t prog_fail_queue[$];
fail_erase_t erase_fail_queue[$];
fail_pending_t pending_progs[$];
fail_pending_t pending_erases[$];
fail_answer_t answer_expect[$];
journal_remap_t journal_remap_expect[$];
sb_t journal_retire_expect[$];
fail_remap_t remap_sent;
remap_result_e result_expect;
bit remap_open;
int unsigned journal_ready_percent = 70;

// Records are acknowledged in order after a random delay. A remapped entry may change in DRAM only
// once its JR_REMAP is acknowledged, and the erase step holds a retired superblock until its
// JR_SB_RETIRE is.
int unsigned fail_ack_delay = 40;
journal_event_t fail_ack_queue[$];
longint unsigned fail_ack_due[$];
logic [36:0] remap_entry_before;
bit remap_record_acked;
bit retire_waiting;
sb_t retire_waiting_sb;
int unsigned remap_writes_checked;
int unsigned retire_holds;  // cycles the erase step held a retired superblock for its record

int unsigned prog_fails_sent;
int unsigned erase_fails_sent;
int unsigned remaps_expected;
int unsigned retired_expected;
int unsigned marks_expected;
int unsigned summary_marks_expected;
int unsigned summary_marks_seen;
int unsigned irqs_expected;
int unsigned prog_fails_seen;
int unsigned erase_fails_seen;
int unsigned remaps_seen;
int unsigned retired_seen;
int unsigned marks_seen;
int unsigned irqs_seen;
int unsigned answers_seen;
int unsigned factory_seen;
int unsigned written_count;
int unsigned covered_count;
int unsigned refused_count;
int unsigned busy_holds;  // cycles an erased report waited while mm_fail was busy

function automatic void fail_model_reset();
  spares_used.delete();
  entry_retired.delete();
  prog_fail_queue.delete();
  erase_fail_queue.delete();
  pending_progs.delete();
  pending_erases.delete();
  answer_expect.delete();
  journal_remap_expect.delete();
  journal_retire_expect.delete();
  fail_ack_queue.delete();
  fail_ack_due.delete();
  remap_record_acked = 0;
  retire_waiting = 0;
  for (int s = 0; s < SUPERBLOCKS; s++) retire_mark[s] = 0;
  for (int s = 0; s < SUPERBLOCKS; s++) summary_mark[s] = 0;
  summary_marks_expected = 0;
  summary_marks_seen = 0;
  remap_open = 0;
  prog_fails_sent = 0;
  erase_fails_sent = 0;
  remaps_expected = 0;
  retired_expected = 0;
  marks_expected = 0;
  irqs_expected = 0;
  prog_fails_seen = 0;
  erase_fails_seen = 0;
  remaps_seen = 0;
  retired_seen = 0;
  marks_seen = 0;
  irqs_seen = 0;
  answers_seen = 0;
  factory_seen = 0;
endfunction

function automatic int unsigned plane_key(int unsigned die, int unsigned plane);
  return die * PLANES + plane;
endfunction

function automatic int unsigned used_of(int unsigned die, int unsigned plane);
  return spares_used.exists(plane_key(die, plane)) ? spares_used[plane_key(die, plane)] : 0;
endfunction

function automatic int unsigned lowest_plane(logic [3:0] planes);
  for (int p = 0; p < 4; p++) begin
    if (planes[p]) return p;
  end
  return 4;
endfunction

function automatic int unsigned block_of(int unsigned sb, int unsigned die, int unsigned plane);
  return (sb * DIES + die) * PLANES + plane;
endfunction

// The summary fills 4 KiB slots from the last die down, one plane page after another on the last
// page of each die, so a plane of die d holds a summary page when the pages of the dies above it
// and of the planes before it do not hold the whole summary
function automatic bit holds_summary(int unsigned die, int unsigned plane);
  longint unsigned summary_slots = (longint'(DIES) * PAGES_PER_BLOCK * PLANES * 4 * 4 + 4095) / 4096;
  longint unsigned unit_slots = PLANES * 4;
  longint unsigned units = (summary_slots + unit_slots - 1) / unit_slots;
  longint unsigned first_die = DIES - units;
  if (die < first_die) return 0;
  return ((die - first_die) * PLANES + plane) * 4 < summary_slots;
endfunction

// The expected outcome of a remap against the model entry, by the rules of the architecture
function automatic remap_result_e model_result(fail_remap_t remap, bit spare_ok);
  int unsigned block = block_of(remap.sb, remap.die, remap.plane);
  bit has_spare = remapped[block] && remap_spare[block] != 13'h1FFF;
  bit switched = has_spare && remap_switch[block] != 8'd0;
  if (!remap.erase && switched) begin
    return (int'(remap.failed_page) < int'(remap_switch[block])) ? REMAP_COVERED : REMAP_REFUSED;
  end
  if (!spare_ok) return REMAP_REFUSED;
  return REMAP_WRITTEN;
endfunction

function automatic logic [36:0] entry_bits(int unsigned block);
  logic [255:0] line = u_blk_dram.read_line((BLK_BASE >> 5) + block / 4);
  return line[(block%4)*64+:37];
endfunction

function automatic bit retired_of(int unsigned block);
  return entry_retired.exists(block) && entry_retired[block];
endfunction

// The record of a written remap, with the whole entry the model gives after it. A refused remap
// writes the retired state into the entry it leaves as it is, unless the state is already there.
function automatic journal_remap_t model_record(fail_remap_t remap, remap_result_e result);
  int unsigned block = block_of(remap.sb, remap.die, remap.plane);
  bit has_spare = remapped[block] && remap_spare[block] != 13'h1FFF;
  logic [12:0] physical = remap_physical[block];
  if (!remapped[block]) physical = 13'(remap.sb);
  if (result == REMAP_REFUSED) begin
    return '{
        sb: remap.sb,
        die: remap.die,
        plane: remap.plane,
        map: '{
            state: {1'b1, 1'b0, remapped[block]},
            switch_page: remapped[block] ? remap_switch[block] : 8'd0,
            spare: remapped[block] ? remap_spare[block] : 13'h1FFF,
            pblock: physical
        }
    };
  end
  if (remapped[block] && !remap.erase && has_spare) physical = remap_spare[block];
  return '{
      sb: remap.sb,
      die: remap.die,
      plane: remap.plane,
      map: '{
          state: {retired_of(block), 2'b01},
          switch_page: remap.erase ? 8'd0 : remap.switch_page,
          spare: 13'(SUPERBLOCKS + used_of(remap.die, remap.plane)),
          pblock: physical
      }
  };
endfunction

function automatic void model_apply(fail_remap_t remap, remap_result_e result);
  int unsigned block = block_of(remap.sb, remap.die, remap.plane);
  if (result == REMAP_WRITTEN) begin
    journal_remap_t record = model_record(remap, result);
    remap_physical[block] = record.map.pblock;
    remap_spare[block] = record.map.spare;
    remap_switch[block] = record.map.switch_page;
    remapped[block] = 1;
    spares_used[plane_key(remap.die, remap.plane)] = used_of(remap.die, remap.plane) + 1;
    remaps_expected++;
    written_count++;
  end else if (result == REMAP_REFUSED) begin
    entry_retired[block] = 1;
    retire_mark[int'(remap.sb)] = 1;
    marks_expected++;
    if (!remap.erase && holds_summary(remap.die, remap.plane)) begin
      summary_mark[int'(remap.sb)] = 1;
      summary_marks_expected++;
    end
    irqs_expected++;
    refused_count++;
  end else begin
    covered_count++;
  end
endfunction

// DRIVERS AND MONITORS
// Only the fail tests draw journal backpressure at random, so the other tests keep their random
// sequences.
bit fail_random_ready = 0;

initial begin
  string name;
  if ($value$plusargs("test=%s", name) && name.len() > 5 && name.substr(0, 4) == "fail_") begin
    fail_random_ready = 1;
  end
end

always @(posedge clk) begin
  fail_ckpt_event_ready <= fail_random_ready ? $urandom_range(99) < journal_ready_percent : 1'b1;
  if (!rst_n) begin
    alloc_fail_prog_valid <= 1'b0;
    gc_fail_erase_valid <= 1'b0;
    ckpt_fail_event_ack <= 1'b0;
    fail_ack_queue.delete();
    fail_ack_due.delete();
  end else begin
    alloc_fail_prog_valid <= 1'b0;
    gc_fail_erase_valid <= 1'b0;
    if (prog_fail_queue.size() != 0) begin
      automatic fail_prog_t next = prog_fail_queue.pop_front();
      alloc_fail_prog_valid <= 1'b1;
      alloc_fail_prog <= next;
      pending_progs.push_back('{
          event_data: next,
          erase: 0,
          planes_left: next.fail_mask & 4'((1 << PLANES) - 1),
          spared: '0,
          skipped: '0,
          arrival: cycle
      });
      prog_fails_sent++;
    end
    if (erase_fail_queue.size() != 0) begin
      automatic fail_erase_t next = erase_fail_queue.pop_front();
      gc_fail_erase_valid <= 1'b1;
      gc_fail_erase <= next;
      pending_erases.push_back('{
          event_data: '{
              prog: '0,
              sb: next.sb,
              page: '0,
              die: next.die,
              fail_mask: next.fail_mask,
              switch_page: '0,
              switch_ok: 1'b1
          },
          erase: 1,
          planes_left: next.fail_mask & 4'((1 << PLANES) - 1),
          spared: '0,
          skipped: '0,
          arrival: cycle
      });
      erase_fails_sent++;
    end

    // Each remap request belongs to the oldest pending event of its kind and its lowest plane
    if (fail_blk_remap_valid && fail_blk_remap_ready) begin
      automatic fail_remap_t remap = fail_blk_remap;
      automatic bit found = 0;
      automatic fail_pending_t head;
      `CHECK(!remap_open, ("remap request while another is open"))
      if (remap.erase && pending_erases.size() != 0) begin
        head  = pending_erases[0];
        found = 1;
      end else if (!remap.erase && pending_progs.size() != 0) begin
        head  = pending_progs[0];
        found = 1;
      end
      `CHECK(found, ("remap request with no pending fail: %p", remap))
      // Fails start in the order they arrive, a program fail first when both come in one cycle
      if (remap.erase && pending_progs.size() != 0 && pending_progs[0].planes_left != '0) begin
        `CHECK(pending_progs[0].arrival > pending_erases[0].arrival,
               ("erase fail of sb %0d started ahead of the program fail of sb %0d that arrived before it",
                remap.sb, pending_progs[0].event_data.sb))
      end
      if (!remap.erase && pending_erases.size() != 0 && pending_erases[0].planes_left != '0) begin
        `CHECK(pending_erases[0].arrival >= pending_progs[0].arrival,
               ("program fail of sb %0d started ahead of the erase fail of sb %0d that arrived before it",
                remap.sb, pending_erases[0].event_data.sb))
      end
      if (found) begin
        automatic int unsigned used = used_of(remap.die, remap.plane);
        automatic bit spare_free = used < spare_limit && SUPERBLOCKS + used < 'h1FFF;
        `CHECK(remap.sb == head.event_data.sb && remap.die == head.event_data.die &&
               int'(remap.plane) == lowest_plane(head.planes_left) &&
               remap.failed_page == head.event_data.page &&
               remap.switch_page == head.event_data.switch_page,
               ("remap request %p does not match the pending fail %p", remap, head.event_data))
        `CHECK(remap.spare == (spare_free ? 13'(SUPERBLOCKS + used) : 13'h1FFF),
               ("remap of die %0d plane %0d offers spare %0d with %0d used", remap.die,
                remap.plane, remap.spare, used))
        `CHECK(remap.spare_ok == (spare_free && head.event_data.switch_ok),
               ("remap spare_ok %0d with %0d spares used and switch_ok %0d", remap.spare_ok, used,
                head.event_data.switch_ok))
        result_expect = model_result(remap, spare_free && head.event_data.switch_ok);
        if (result_expect == REMAP_WRITTEN || (result_expect == REMAP_REFUSED &&
                                               !retired_of(block_of(remap.sb, remap.die, remap.plane)))) begin
          journal_remap_expect.push_back(model_record(remap, result_expect));
        end
      end
      `CHECK(!retire_waiting, ("remap of superblock %0d accepted while the erase step holds superblock %0d for its JR_SB_RETIRE",
                               remap.sb, retire_waiting_sb))
      remap_sent = remap;
      remap_open = 1;
      remap_record_acked = 0;
      remap_entry_before = entry_bits(block_of(remap.sb, remap.die, remap.plane));
    end
    // The entry in DRAM keeps its old bits 36:0 until the record of the remap is acknowledged
    if (remap_open && !remap_record_acked) begin
      automatic int unsigned block = block_of(remap_sent.sb, remap_sent.die, remap_sent.plane);
      `CHECK(entry_bits(block) == remap_entry_before,
             ("block-table entry %0d changed to %h before its JR_REMAP was acknowledged", block,
              entry_bits(block)))
      remap_writes_checked++;
    end
    if (blk_fail_remap_done_valid) begin
      `CHECK(remap_open, ("remap done with no request"))
      `CHECK(blk_fail_remap_done == REMAP_COVERED || remap_record_acked ||
             (blk_fail_remap_done == REMAP_REFUSED && remap_entry_before[36]),
             ("remap of sb %0d die %0d plane %0d answered written with no acknowledged JR_REMAP",
              remap_sent.sb, remap_sent.die, remap_sent.plane))
      if (remap_open) begin
        automatic int unsigned plane = int'(remap_sent.plane);
        `CHECK(blk_fail_remap_done == result_expect,
               ("remap of sb %0d die %0d plane %0d answered %s, expected %s", remap_sent.sb,
                remap_sent.die, plane, blk_fail_remap_done.name(), result_expect.name()))
        model_apply(remap_sent, result_expect);
        if (remap_sent.erase && pending_erases.size() != 0) begin
          pending_erases[0].planes_left[plane] = 1'b0;
          if (pending_erases[0].planes_left == '0) void'(pending_erases.pop_front());
        end else if (!remap_sent.erase && pending_progs.size() != 0) begin
          pending_progs[0].planes_left[plane] = 1'b0;
          if (result_expect == REMAP_REFUSED) pending_progs[0].skipped[plane] = 1'b1;
          else pending_progs[0].spared[plane] = 1'b1;
          if (pending_progs[0].planes_left == '0) begin
            answer_expect.push_back('{
                prog: pending_progs[0].event_data.prog,
                spared: pending_progs[0].spared,
                skipped: pending_progs[0].skipped
            });
            void'(pending_progs.pop_front());
          end
        end
      end
      remap_open = 0;
    end
    // A fail without a failed plane gets an answer at once
    if (pending_progs.size() != 0 && pending_progs[0].planes_left == '0 && !remap_open) begin
      answer_expect.push_back('{prog: pending_progs[0].event_data.prog, spared: '0, skipped: '0});
      void'(pending_progs.pop_front());
    end
    if (pending_erases.size() != 0 && pending_erases[0].planes_left == '0 && !remap_open) begin
      void'(pending_erases.pop_front());
    end

    if (fail_alloc_answer_valid) begin
      `CHECK(answer_expect.size() != 0, ("answer %p with none expected", fail_alloc_answer))
      if (answer_expect.size() != 0) begin
        `CHECK(fail_alloc_answer == answer_expect[0],
               ("answer %p, expected %p", fail_alloc_answer, answer_expect[0]))
        void'(answer_expect.pop_front());
      end
      answers_seen++;
    end
    if (fail_blk_retire_valid) begin
      `CHECK(retire_mark[int'(fail_blk_retire)], ("retire mark of superblock %0d not expected",
                                                   fail_blk_retire))
      marks_seen++;
    end
    if (fail_blk_summary_valid) begin
      `CHECK(summary_mark[int'(fail_blk_summary)], ("summary mark of superblock %0d not expected",
                                                     fail_blk_summary))
      summary_marks_seen++;
    end
    if (blk_fail_retired_valid) begin
      `CHECK(retire_mark[int'(blk_fail_retired)],
             ("superblock %0d retired without a mark", blk_fail_retired))
      retire_mark[int'(blk_fail_retired)] = 0;
      journal_retire_expect.push_back(blk_fail_retired);
      retired_expected++;
      `CHECK(!retire_waiting, ("superblock %0d retired while %0d waits for its record",
                               blk_fail_retired, retire_waiting_sb))
      retire_waiting = 1;
      retire_waiting_sb = blk_fail_retired;
    end
    if (retire_waiting) begin
      `CHECK(!(gc_blk_erased_valid && gc_blk_erased_ready),
             ("erased report accepted while superblock %0d waits for its JR_SB_RETIRE",
              retire_waiting_sb))
      retire_holds++;
    end

    // Acknowledges in order
    if (fail_ckpt_event_valid && fail_ckpt_event_ready) begin
      automatic longint unsigned due = cycle + 1 +
          (fail_random_ready ? $urandom_range(fail_ack_delay) : 2);
      if (fail_ack_due.size() != 0 && fail_ack_due[$] >= due) due = fail_ack_due[$] + 1;
      fail_ack_queue.push_back(fail_ckpt_event);
      fail_ack_due.push_back(due);
    end
    ckpt_fail_event_ack <= 1'b0;
    if (fail_ack_due.size() != 0 && fail_ack_due[0] <= cycle) begin
      automatic journal_event_t acked = fail_ack_queue.pop_front();
      void'(fail_ack_due.pop_front());
      ckpt_fail_event_ack <= 1'b1;
      if (acked.kind == JR_REMAP) begin
        `CHECK(remap_open && !remap_record_acked, ("JR_REMAP acknowledged with no remap waiting"))
        remap_record_acked = 1;
      end else if (acked.kind == JR_SB_RETIRE) begin
        `CHECK(retire_waiting && MM_JOURNAL_PAYLOAD_W'(retire_waiting_sb) == acked.payload,
               ("JR_SB_RETIRE of payload %h acknowledged with none waiting", acked.payload))
        retire_waiting = 0;
      end
    end
    if (fail_ckpt_event_valid && fail_ckpt_event_ready) begin
      if (fail_ckpt_event.kind == JR_REMAP) begin
        `CHECK(journal_remap_expect.size() != 0, ("journal remap with none expected"))
        if (journal_remap_expect.size() != 0) begin
          `CHECK(fail_ckpt_event.payload == MM_JOURNAL_PAYLOAD_W'(journal_remap_expect[0]),
                 ("journal remap payload %h, expected %p", fail_ckpt_event.payload,
                  journal_remap_expect[0]))
          void'(journal_remap_expect.pop_front());
        end
      end else if (fail_ckpt_event.kind == JR_SB_RETIRE) begin
        `CHECK(journal_retire_expect.size() != 0, ("journal retire with none expected"))
        if (journal_retire_expect.size() != 0) begin
          `CHECK(fail_ckpt_event.payload == MM_JOURNAL_PAYLOAD_W'(journal_retire_expect[0]),
                 ("journal retire payload %h, expected superblock %0d", fail_ckpt_event.payload,
                  journal_retire_expect[0]))
          void'(journal_retire_expect.pop_front());
        end
      end else begin
        `CHECK(0, ("journal event of kind %s", fail_ckpt_event.kind.name()))
      end
    end
    if (gc_blk_erased_valid && !gc_blk_erased_ready && fail_blk_busy) busy_holds++;
    if (fail_csr_stat.prog_fail) prog_fails_seen++;
    if (fail_csr_stat.erase_fail) erase_fails_seen++;
    if (fail_csr_stat.remap) remaps_seen++;
    if (fail_csr_stat.retired) retired_seen++;
    if (fail_csr_irq) irqs_seen++;
    if (blk_fail_factory_valid) factory_seen++;
  end
end

// SEQUENCES
// List bad blocks and format, so run-time spares follow the factory ones
task automatic fail_factory(int unsigned count);
  int unsigned rank[int unsigned];
  for (int i = 0; i < int'(count); i++) begin
    int unsigned block = (i < 2) ? block_of(2, 1, 0) + i * DIES * PLANES :
        $urandom_range(BLOCKS - 1);
    int unsigned key = block % (DIES * PLANES);
    bad_table.push_back('{sb: sb_t'(block / (DIES * PLANES)),
                        die: die_t'((block / PLANES) % DIES), plane: 2'(block % PLANES)});
    remapped[block] = 1;
    remap_physical[block] = 13'(block / (DIES * PLANES));
    remap_spare[block] = 13'(SUPERBLOCKS + (rank.exists(key) ? rank[key] : 0));
    remap_switch[block] = 8'd0;
    rank[key] = rank.exists(key) ? rank[key] + 1 : 1;
  end
  wait_cycles(40);
  factory_seen = 0;
  format_and_check();
  spares_used.delete();
  foreach (rank[key]) spares_used[key] = rank[key];
  `CHECK(factory_seen == count, ("%0d factory spares counted by mm_fail, %0d listed", factory_seen,
                                 count))
endtask

function automatic void send_prog_fail(int unsigned prog, int unsigned sb, int unsigned page,
                                       int unsigned die, logic [3:0] mask,
                                       int unsigned switch_page, bit switch_ok = 1);
  prog_fail_queue.push_back('{
      prog: prog_id_t'(prog),
      sb: sb_t'(sb),
      page: page_t'(page),
      die: die_t'(die),
      fail_mask: mask,
      switch_page: page_t'(switch_page),
      switch_ok: switch_ok
  });
endfunction

function automatic void send_erase_fail(int unsigned sb, int unsigned die, logic [3:0] mask);
  erase_fail_queue.push_back('{sb: sb_t'(sb), die: die_t'(die), fail_mask: mask});
endfunction

task automatic fail_drain();
  int unsigned idle = 0;
  longint unsigned start = cycle;
  while (idle < 30 && cycle - start < 200000) begin
    @(posedge clk);
    idle = (prog_fail_queue.size() == 0 && erase_fail_queue.size() == 0 && !fail_blk_busy &&
            !remap_open && !fail_ckpt_event_valid && fail_ack_queue.size() == 0 &&
            !retire_waiting) ? idle + 1 : 0;
  end
  `CHECK(idle >= 30, ("fail handling did not drain"))
endtask

// Lookups of every page of the blocks of one die, checked against the model by the monitor
task automatic fail_lookups(int unsigned sb, int unsigned die);
  for (int page = 0; page < int'(PAGES_PER_BLOCK); page++) begin
    // Half of them read the block table even where the bitmap bit is clear, as a rebuild does
    pblock_queue.push_back('{tag: '0, sb: sb_t'(sb), die: die_t'(die), page: page_t'(page),
                           planes: '1, from_table: 1'($urandom_range(1))});
  end
  while (pblock_queue.size() != 0 || pblock_expect.size() != 0) @(posedge clk);
endtask

task automatic check_remap_entries();
  int unsigned idle = 0;
  while (idle < 20) begin
    @(posedge clk);
    idle = (u_blk_dram.writes_outstanding == 0) ? idle + 1 : 0;
  end
  for (int unsigned block = 0; block < BLOCKS; block++) begin
    if (remapped[block]) begin
      logic [255:0] data = u_blk_dram.read_line((BLK_BASE >> 5) + block / 4);
      logic [63:0] entry = data[(block%4)*64+:64];
      `CHECK(entry[12:0] == remap_physical[block] && entry[25:13] == remap_spare[block] &&
             entry[33:26] == remap_switch[block] && entry[36:34] == {retired_of(block), 2'b01},
             ("block %0d entry %h, expected physical %0d spare %0d switch %0d retired %0d", block,
              entry, remap_physical[block], remap_spare[block], remap_switch[block],
              retired_of(block)))
    end else if (retired_of(block)) begin
      logic [255:0] data = u_blk_dram.read_line((BLK_BASE >> 5) + block / 4);
      logic [63:0] entry = data[(block%4)*64+:64];
      `CHECK(entry[12:0] == 13'(block / (DIES * PLANES)) && entry[25:13] == 13'h1FFF &&
             entry[33:26] == '0 && entry[36:34] == 3'd4,
             ("block %0d entry %h, expected the retired state alone", block, entry))
    end
  end
endtask

task automatic fail_fence(int sb);
  int unsigned fences_before = fences_done;
  longint unsigned start = cycle;
  fence_queue.push_back(sb_t'(sb));
  while (fences_done == fences_before && cycle - start < 20000) @(posedge clk);
  `CHECK(fences_done == fences_before + 1, ("fence of victim %0d never met", sb))
endtask

// An erase of a closed superblock that has been picked as a victim, with erase fails of some dies
// reported ahead of the erased report as mm_gc does
task automatic fail_erase(int sb, int unsigned fail_dies, logic [3:0] mask, bit fenced = 0);
  longint unsigned start;
  if (!fenced) fail_fence(sb);
  for (int unsigned d = 0; d < fail_dies; d++) send_erase_fail(sb, (d * 3) % DIES, mask);
  while (erase_fail_queue.size() != 0) @(posedge clk);
  wait_cycles(2);
  erased_queue.push_back('{sb: sb_t'(sb), fail: fail_dies != 0});
  while (erased_queue.size() != 0 || gc_blk_erased_valid) @(posedge clk);
  start = cycle;
  while ((!gc_blk_erased_ready || u_blk.u_erase.state_q != 0) && cycle - start < 50000) begin
    @(posedge clk);
  end
  wait_cycles(30);
  sb_erase[sb]++;
  sb_count[sb] = 0;
  for (int b = 0; b < DIES * PLANES; b++) begin
    int unsigned block = sb * DIES * PLANES + b;
    blk_count[block] = 0;
    if (remapped[block] && remap_spare[block] != 13'h1FFF) remap_switch[block] = 8'd0;
  end
  sb_live[sb].delete();
  victim[sb]  = 0;
  closed[sb]  = 0;
  granted[sb] = 0;
  erases_done++;
endtask

// Take, close and pick a superblock of a stream, ready for its erase
task automatic fail_victim(stream_e stream, output int sb);
  int picked;
  gc_take(stream, sb);
  if (sb < 0) return;
  close_queue.push_back(sb);
  closed[sb] = 1;
  wait_cycles(20);
  gc_pick((stream == STREAM_MAP) ? VICTIM_MAP : VICTIM_DATA, 1, picked);
  `CHECK(picked == sb, ("victim %0d picked, %0d expected", picked, sb))
endtask

task automatic fail_back_in_pool(int sb, bit retired);
  if (!retired) begin
    free_set[sb] = 1;
    pool_model++;
    refill_reserves();
  end
  wait_cycles(12);
  `CHECK(int'(blk_sched_free_count) == pool_model,
         ("free count %0d after the erase of %0d, expected %0d", blk_sched_free_count, sb,
          pool_model))
endtask

task automatic fail_totals();
  fail_drain();
  wait_cycles(50);
  `CHECK(pending_progs.size() == 0 && pending_erases.size() == 0 && answer_expect.size() == 0,
         ("fails left unanswered: %0d programs, %0d erases, %0d answers", pending_progs.size(),
          pending_erases.size(), answer_expect.size()))
  `CHECK(journal_remap_expect.size() == 0 && journal_retire_expect.size() == 0,
         ("journal events missing: %0d remaps, %0d retires", journal_remap_expect.size(),
          journal_retire_expect.size()))
  `CHECK(prog_fails_seen == prog_fails_sent && erase_fails_seen == erase_fails_sent,
         ("fail counters %0d and %0d, sent %0d and %0d", prog_fails_seen, erase_fails_seen,
          prog_fails_sent, erase_fails_sent))
  `CHECK(remaps_seen == remaps_expected && retired_seen == retired_expected,
         ("remap and retire counters %0d and %0d, expected %0d and %0d", remaps_seen,
          retired_seen, remaps_expected, retired_expected))
  `CHECK(marks_seen == marks_expected && irqs_seen == irqs_expected,
         ("retire marks %0d and interrupts %0d, expected %0d and %0d", marks_seen, irqs_seen,
          marks_expected, irqs_expected))
  `CHECK(summary_marks_seen == summary_marks_expected,
         ("summary marks %0d, expected %0d", summary_marks_seen, summary_marks_expected))
  `CHECK(remaps_expected == 0 || remap_writes_checked != 0,
         ("no cycle of a written remap was checked against its record"))
  `CHECK(retired_expected == 0 || retire_holds != 0,
         ("no retired superblock was seen waiting for its record"))
  check_remap_entries();
  $display("fails: %0d programs, %0d erases, %0d written, %0d covered, %0d refused, %0d retired, %0d remap cycles checked, %0d retire cycles held",
           prog_fails_sent, erase_fails_sent, written_count, covered_count, refused_count,
           retired_seen, remap_writes_checked, retire_holds);
endtask

// TESTS
task automatic fail_program_streams();
  stream_e streams[4] = '{STREAM_HOT, STREAM_COLD, STREAM_GC, STREAM_MAP};
  int sb[4];
  fail_factory(6);
  foreach (streams[s]) gc_take(streams[s], sb[s]);
  // One fail per stream, on different dies and planes, then lookups of every page
  foreach (streams[s]) begin
    int unsigned die = (s * 5 + 1) % DIES;
    int unsigned page = 2 + s;
    send_prog_fail(s, sb[s], page, die, 4'(1) << (s % PLANES), page + 1 + s % 2);
  end
  fail_drain();
  foreach (streams[s]) fail_lookups(sb[s], (s * 5 + 1) % DIES);
  fail_totals();
  `CHECK(written_count == 4 && refused_count == 0, ("every stream should have taken a spare"))
endtask

task automatic fail_program_no_spare();
  int sb;
  int unsigned used;
  fail_factory(4);
  gc_take(STREAM_HOT, sb);
  // Plane 0 of die 1 holds two factory spares, and the limit allows no more
  used = used_of(1, 0);
  spare_limit = used;
  send_prog_fail(1, sb, 3, 1, 4'b0001, 5);
  // A plane with fewer factory spares still gets one
  for (int d = 0; d < int'(DIES); d++) begin
    if (used_of(d, PLANES - 1) < used) begin
      send_prog_fail(2, sb, 3, d, 4'(1) << (PLANES - 1), 5);
      break;
    end
  end
  // A fail that came back after the last page of its die was issued has no switch page
  send_prog_fail(3, sb, PAGES_PER_BLOCK - 1, 2, 4'b0001, 0, 0);
  // The summary program on the last die fails, which loses its summary page
  send_prog_fail(4, sb, PAGES_PER_BLOCK - 1, DIES - 1, 4'b0001, 0, 0);
  fail_drain();
  fail_lookups(sb, 1);
  fail_totals();
  `CHECK(refused_count >= 3 && retire_mark[sb], ("no plane ran out of spares"))
  `CHECK(summary_marks_seen == 1, ("%0d summary marks, expected one", summary_marks_seen))
  spare_limit = 13'h1FFF;
endtask

// Two fails of one block: one before the switch page is covered, one on the spare is refused
task automatic fail_program_twice();
  int sb;
  fail_factory(2);
  gc_take(STREAM_COLD, sb);
  send_prog_fail(10, sb, 4, 3 % DIES, 4'b0001, 7);
  fail_drain();
  send_prog_fail(11, sb, 5, 3 % DIES, 4'b0001, 8);
  send_prog_fail(12, sb, 7, 3 % DIES, 4'b0001, 9);
  fail_drain();
  fail_lookups(sb, 3 % DIES);
  fail_totals();
  `CHECK(written_count == 1 && covered_count == 1 && refused_count == 1,
         ("expected one written, one covered and one refused remap"))
endtask

// Erase fails with spares: written with switch page 0 before the erase step, pool as usual
task automatic fail_erase_spare(bit with_spare);
  int sb;
  fail_factory(3);
  fail_victim(STREAM_HOT, sb);
  if (sb < 0) return;
  if (!with_spare) spare_limit = 0;
  fail_erase(sb, 2, 4'((1 << PLANES) - 1));
  fail_drain();
  fail_back_in_pool(sb, !with_spare);
  spare_limit = 13'h1FFF;
  fail_lookups(sb, 0);
  fail_lookups(sb, 3 % DIES);
  fail_totals();
  if (with_spare) begin
    `CHECK(written_count == 2 * PLANES && retired_seen == 0, ("erase fails did not all remap"))
  end else begin
    `CHECK(retired_seen == 1 && busy_holds > 0, ("superblock %0d was not retired", sb))
  end
endtask

// A program fail marks the superblock, and its next erase retires it. A mid-block spare of
// another superblock serves from page 0 after that superblock's erase.
task automatic fail_retire_at_erase();
  int sb;
  int other;
  fail_factory(2);
  fail_victim(STREAM_GC, other);
  send_prog_fail(20, other, 6, 0, 4'b0001, 9);
  fail_drain();
  fail_erase(other, 0, '0);
  fail_back_in_pool(other, 0);
  fail_lookups(other, 0);
  fail_victim(STREAM_HOT, sb);
  spare_limit = 0;
  send_prog_fail(21, sb, 2, 1 % DIES, 4'b0001, 3);
  fail_drain();
  spare_limit = 13'h1FFF;
  fail_erase(sb, 0, '0);
  fail_back_in_pool(sb, 1);
  fail_totals();
  `CHECK(retired_seen == 1, ("superblock %0d was not retired at its erase", sb))
endtask

// An erase fail that arrives behind queued program fails of the same plane takes the spare after
// theirs, as the flash statuses came
task automatic fail_order();
  int sb;
  int victim_sb;
  int unsigned program_block;
  int unsigned victim_block;
  fail_factory(2);
  gc_take(STREAM_HOT, sb);
  fail_victim(STREAM_COLD, victim_sb);
  if (victim_sb < 0) return;
  fail_fence(victim_sb);
  send_prog_fail(30, sb, 2, 1 % DIES, 4'b0001, 3);
  send_prog_fail(31, sb, 2, 2 % DIES, 4'b0001, 3);
  send_prog_fail(32, sb, 2, 0, 4'b0001, 3);
  while (prog_fail_queue.size() != 0) @(posedge clk);
  `CHECK(pending_progs.size() == 3, ("the program fails were handled before the erase fail came"))
  fail_erase(victim_sb, 1, 4'b0001, 1);
  fail_back_in_pool(victim_sb, 0);
  fail_totals();
  program_block = block_of(sb, 0, 0);
  victim_block = block_of(victim_sb, 0, 0);
  `CHECK(remapped[program_block] && remapped[victim_block] &&
         remap_spare[program_block] < remap_spare[victim_block],
         ("die 0 plane 0 gave spare %0d to the program fail and %0d to the later erase fail",
          remap_spare[program_block], remap_spare[victim_block]))
endtask

// Program and erase fails back to back, several in flight, against a random spare limit
task automatic fail_burst(int unsigned rounds);
  int sb[4];
  fail_factory(8);
  for (int s = 0; s < 3; s++) gc_take(stream_e'(s), sb[s]);
  for (int unsigned r = 0; r < rounds; r++) begin
    int unsigned count = $urandom_range(12, 1);
    spare_limit = $urandom_range(9, 1);
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned page = $urandom_range(PAGES_PER_BLOCK - 2);
      int s = $urandom_range(2);
      int unsigned switch_page = page + 1 + $urandom_range(1);
      if (switch_page > PAGES_PER_BLOCK - 1) switch_page = PAGES_PER_BLOCK - 1;
      send_prog_fail(r * 16 + i, sb[s], page, $urandom_range(DIES - 1), 4'($urandom_range(15)),
                     switch_page, $urandom_range(9) != 0);
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(5));
    end
    fail_drain();
  end
  spare_limit = 13'h1FFF;
  for (int s = 0; s < 3; s++) fail_lookups(sb[s], $urandom_range(DIES - 1));
  fail_totals();
  `CHECK(written_count > 0 && covered_count > 0 && refused_count > 0,
         ("the burst missed an outcome: %0d written, %0d covered, %0d refused", written_count,
          covered_count, refused_count))
endtask

// The block table after a format that keeps grown bad blocks: every spare stays with switch page 0
// and physical block = superblock, the retired state stays where it was, counts start from 0, a
// superblock with a retired entry stays out of the pool, and the factory table takes the spares
// after the highest kept spare of each plane.
function automatic void keep_format_model(output int retired_sbs, output int kept);
  int unsigned next[int unsigned];
  bit retired_sb[int unsigned];
  retired_sbs = 0;
  kept = 0;
  spares_used.delete();
  for (int unsigned block = 0; block < BLOCKS; block++) begin
    int unsigned sb = block / (DIES * PLANES);
    int unsigned key = block % (DIES * PLANES);
    if (remapped[block] && remap_spare[block] != 13'h1FFF) begin
      kept++;
      remap_physical[block] = 13'(sb);
      remap_switch[block] = 8'd0;
      if (!next.exists(key) || next[key] < remap_spare[block] - SUPERBLOCKS + 1) begin
        next[key] = remap_spare[block] - SUPERBLOCKS + 1;
      end
    end else begin
      remapped[block] = 0;
    end
    if (retired_of(block)) retired_sb[sb] = 1;
    blk_count[block] = 0;
  end
  foreach (bad_table[i]) begin
    int unsigned block = block_of(bad_table[i].sb, bad_table[i].die, bad_table[i].plane);
    int unsigned key = block % (DIES * PLANES);
    int unsigned rank = next.exists(key) ? next[key] : 0;
    remapped[block] = 1;
    remap_physical[block] = 13'(bad_table[i].sb);
    remap_spare[block] = 13'(SUPERBLOCKS + rank);
    remap_switch[block] = 8'd0;
    next[key] = rank + 1;
  end
  foreach (next[key]) spares_used[key] = next[key];
  for (int s = 0; s < SUPERBLOCKS; s++) begin
    retire_mark[s] = 0;
    summary_mark[s] = 0;
    sb_erase[s] = 0;
    sb_count[s] = 0;
    sb_live[s].delete();
    granted[s] = 0;
    closed[s] = 0;
    victim[s] = 0;
    free_set[s] = !retired_sb.exists(s);
    if (retired_sb.exists(s)) retired_sbs++;
  end
  pool_model = SUPERBLOCKS - retired_sbs - 2;
  gc_reserve_model = 1;
  map_reserve_model = 1;
  gc_reserve_erase = 0;
  map_reserve_erase = 0;
  gc_reserve_spread = 0;
endfunction

// The same after a format that does not keep them
function automatic void fresh_format_model();
  int unsigned rank[int unsigned];
  spares_used.delete();
  entry_retired.delete();
  for (int unsigned block = 0; block < BLOCKS; block++) begin
    remapped[block]  = 0;
    blk_count[block] = 0;
  end
  foreach (bad_table[i]) begin
    int unsigned block = block_of(bad_table[i].sb, bad_table[i].die, bad_table[i].plane);
    int unsigned key = block % (DIES * PLANES);
    remapped[block] = 1;
    remap_physical[block] = 13'(bad_table[i].sb);
    remap_spare[block] = 13'(SUPERBLOCKS + (rank.exists(key) ? rank[key] : 0));
    remap_switch[block] = 8'd0;
    rank[key] = rank.exists(key) ? rank[key] + 1 : 1;
  end
  foreach (rank[key]) spares_used[key] = rank[key];
  for (int s = 0; s < SUPERBLOCKS; s++) begin
    retire_mark[s] = 0;
    summary_mark[s] = 0;
    sb_erase[s] = 0;
    sb_count[s] = 0;
    sb_live[s].delete();
    granted[s] = 0;
    closed[s] = 0;
    victim[s] = 0;
    free_set[s] = 1;
  end
  pool_model = SUPERBLOCKS - 2;
  gc_reserve_model = 1;
  map_reserve_model = 1;
  gc_reserve_erase = 0;
  map_reserve_erase = 0;
  gc_reserve_spread = 0;
endfunction

// Takes every free superblock, which the model checks against the free set, so a retired one
// can never be granted
task automatic fail_take_all();
  int sb;
  while (pool_model > 0 || gc_reserve_model || map_reserve_model) begin
    stream_e stream = gc_reserve_model ? STREAM_GC : map_reserve_model ? STREAM_MAP : STREAM_HOT;
    if (stream == STREAM_HOT && int'(pool_model) <= FREE_CRITICAL) break;
    gc_take(stream, sb);
    if (sb < 0) break;
  end
endtask

// Lookups of every page of each die that holds a remapped block, so a bitmap bit that is missing or
// set for the wrong plane shows
task automatic keep_lookups();
  bit done[int unsigned];
  for (int unsigned block = 0; block < BLOCKS; block++) begin
    int unsigned group = block / PLANES;
    if (remapped[block] && !done.exists(group)) begin
      done[group] = 1;
      fail_lookups(group / DIES, group % DIES);
    end
  end
endtask

// Grown bad blocks of every kind, a format with CTRL bit 2 that keeps them, run-time fails that
// take the next spares, and a format without the bit that forgets them
task automatic fail_keep_format();
  int sb_prog;
  int sb_erased;
  int sb_marked;
  int sb_retired;
  int retired_sbs;
  int kept;
  int unsigned die_prog = 1 % DIES;
  int unsigned die_erase = 0;
  int unsigned die_marked = 2 % DIES;
  logic [3:0] last_plane = 4'(1) << (PLANES - 1);
  fail_factory(4);

  // Program fail with a spare, mid-block
  gc_take(STREAM_COLD, sb_prog);
  send_prog_fail(30, sb_prog, 3, die_prog, last_plane, 5);
  fail_drain();

  // Erase fail with a spare, then back in the pool
  fail_victim(STREAM_HOT, sb_erased);
  fail_erase(sb_erased, 1, last_plane);
  fail_drain();
  fail_back_in_pool(sb_erased, 0);

  // Refused remap of an open superblock, marked and not yet erased
  gc_take(STREAM_HOT, sb_marked);
  spare_limit = 0;
  send_prog_fail(31, sb_marked, 2, die_marked, 4'(1) << (PLANES - 1), 4);
  fail_drain();

  // Refused remap and erase, so the superblock is retired
  fail_victim(STREAM_GC, sb_retired);
  send_prog_fail(32, sb_retired, 1, 0, 4'b0001, 2);
  fail_drain();
  spare_limit = 13'h1FFF;
  fail_erase(sb_retired, 0, '0);
  fail_back_in_pool(sb_retired, 1);
  fail_totals();
  `CHECK(written_count == 2 && refused_count == 2 && retired_seen == 1,
         ("grown bad blocks: %0d written, %0d refused, %0d retired", written_count, refused_count,
          retired_seen))

  // Keep format, with the factory table applied on top
  quiesce();
  keep_format_model(retired_sbs, kept);
  `CHECK(retired_sbs == 2, ("%0d superblocks hold a retired entry, expected 2", retired_sbs))
  factory_seen = 0;
  format_keep = 1;
  format_and_check();
  format_keep = 0;
  `CHECK(factory_seen == kept + bad_table.size(),
         ("%0d spares reported to mm_fail, expected %0d kept and %0d listed", factory_seen, kept,
          bad_table.size()))
  check_remap_entries();
  foreach (free_set[s]) begin
    sb_info_t info = u_blk.u_pool.u_info_ram.g_array.memory_q[s];
    if (!free_set[s]) begin
      `CHECK(info.state == SB_VICTIM, ("retired superblock %0d in state %s", s, info.state.name()))
    end
  end
  `CHECK(!free_set[sb_marked] && !free_set[sb_retired] && free_set[sb_prog] && free_set[sb_erased],
         ("wrong superblocks kept out of the pool"))
  keep_lookups();

  // Run-time spares follow the highest kept spare of their plane
  gc_take(STREAM_COLD, sb_prog);
  send_prog_fail(33, sb_prog, 4, die_prog, last_plane, 6);
  send_prog_fail(34, sb_prog, 4, die_erase, last_plane, 6);
  fail_drain();
  fail_lookups(sb_prog, die_prog);
  fail_totals();
  fail_take_all();
  `CHECK(written_count == 4, ("%0d remaps written, expected 4", written_count))

  // A format without the bit forgets them
  quiesce();
  fresh_format_model();
  format_and_check();
  check_remap_entries();
  keep_lookups();
  fail_take_all();
endtask

task automatic fail_test(string test, output bit known);
  int unsigned rounds = 20;
  void'($value$plusargs("rounds=%d", rounds));
  known = 1;
  case (test)
    "fail_program_streams": fail_program_streams();
    "fail_program_no_spare": fail_program_no_spare();
    "fail_program_twice": fail_program_twice();
    "fail_erase_spare": fail_erase_spare(1);
    "fail_erase_no_spare": fail_erase_spare(0);
    "fail_retire_at_erase": fail_retire_at_erase();
    "fail_burst": fail_burst(rounds);
    "fail_order": fail_order();
    "fail_keep_format": fail_keep_format();
    default: known = 0;
  endcase
  if (known) check_state();
endtask
