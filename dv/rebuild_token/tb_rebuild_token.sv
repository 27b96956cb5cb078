// Token-rule bench: random questions against a model of the rule, and LPN histories rebuilt end to end.
module tb_rebuild_token;
  import mm_pkg::*;

  localparam int unsigned LANES = 8;  // histories rebuilt at once
  localparam longint unsigned VERSION_SPAN = 64'd1 << 47;

  typedef struct {
    bit trim;  // a trim or an uncorrectable mark, otherwise a write
    bit mark;  // the trim is an uncorrectable mark
    version_t version;
    ppa_t slot;
  } op_t;

  logic clk;
  logic rst_n;
  logic judge_valid;
  logic judge_ready;
  rebuild_judge_t judge;
  logic verdict_valid;
  logic verdict_ready;
  rebuild_verdict_t verdict;

  // SETTINGS
  string test;
  int unsigned seed;
  int unsigned questions;
  int unsigned histories;
  int unsigned ready_percent;
  int unsigned valid_percent;

  // STATE
  int unsigned errors = 0;
  rebuild_verdict_t expected_queue[$];
  int unsigned verdicts_seen[3];
  int unsigned answers = 0;
  bit lane_waiting[LANES];
  int unsigned lane_history[LANES];
  bit histories_mode = 0;
  bit no_trim_input;

  // One history per lane
  op_t lane_ops[LANES][$];
  version_t lane_stamp[LANES];
  entry_t lane_entry[LANES];
  token_t lane_tokens[LANES][$];
  ppa_t lane_token_slots[LANES][$];
  lpn_t lane_lpn[LANES];
  int unsigned histories_done = 0;
  int unsigned histories_started = 0;
  int unsigned history_applies = 0;

  mm_rebuild_token u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .judge_valid  (judge_valid),
      .judge_ready  (judge_ready),
      .judge        (judge),
      .verdict_valid(verdict_valid),
      .verdict_ready(verdict_ready),
      .verdict      (verdict)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic void fail(string message);
    $error("%s", message);
    errors++;
  endfunction

  function automatic version_t random_version();
    return version_t'({$urandom, $urandom}) % version_t'(VERSION_SPAN);
  endfunction

  // RULE MODEL
  // Written from the two cases of the token rule in the architecture. A token is applied when
  // the entry holds no PPA and the token is later than both the map-page copy and every trim or
  // mark of its LPN, or when the entry's slot holds another LPN or an older version of this one.
  function automatic rebuild_verdict_e rule(rebuild_judge_t question);
    bit holds_ppa;
    bit case_one;
    bit case_two;
    if (question.token.kind != TOKEN_DATA) return VERDICT_KEEP;
    holds_ppa = question.entry.wb == 1'b0 && question.entry.value != MM_PPA_UNMAPPED &&
        question.entry.value != MM_PPA_UNC;
    case_one = !holds_ppa && question.stamp < question.token.version &&
        !(question.trim_valid && question.trim > question.token.version);
    case_two = holds_ppa && question.target_ok && (question.target.kind != TOKEN_DATA ||
                                                   question.target.id != question.token.id ||
                                                   question.token.version > question.target.version);
    if (case_one) return VERDICT_EMPTY;
    if (case_two) return VERDICT_NEWER;
    return VERDICT_KEEP;
  endfunction

  // RANDOM QUESTIONS
  // Versions are drawn close together so that equal and neighbouring values are common.
  function automatic rebuild_judge_t random_question();
    rebuild_judge_t question;
    version_t base = random_version();
    question = '0;
    question.ctx = ctx_t'($urandom);
    question.slot = ppa_t'($urandom);
    question.token.kind = ($urandom % 8 == 0) ? token_kind_e'($urandom % 4) : TOKEN_DATA;
    question.token.id = lpn_t'($urandom % 16);
    question.token.version = base + version_t'($urandom % 5);
    case ($urandom % 5)
      0: question.entry = MM_ENTRY_UNMAPPED;
      1: question.entry = MM_ENTRY_UNC;
      2: question.entry = '{wb: 1'b1, value: ppa_t'($urandom)};
      default: question.entry = '{wb: 1'b0, value: ppa_t'($urandom % 32'h7FFF_FFFE)};
    endcase
    question.target_ok = $urandom % 6 != 0;
    question.target.kind = ($urandom % 6 == 0) ? token_kind_e'($urandom % 4) : TOKEN_DATA;
    question.target.id = ($urandom % 4 == 0) ? lpn_t'($urandom % 16) : question.token.id;
    question.target.version = base + version_t'($urandom % 5);
    question.stamp = base + version_t'($urandom % 5);
    question.trim_valid = $urandom % 2;
    question.trim = base + version_t'($urandom % 5);
    return question;
  endfunction

  // HISTORIES
  // Each lane takes the writes and trims of one LPN, a map-page copy written back at a random
  // point, and the tokens a scan would find. The tokens are judged in random order, each
  // against the entry left by the ones before. The trims and marks after the copy are then
  // applied as the rebuild does, each winning over an entry without a PPA or with an older one. The entry must end on the newest write, unless a trim or mark
  // is newer.
  function automatic void start_history(int unsigned lane);
    int unsigned count = 1 + $urandom % 8;
    version_t version = random_version();
    op_t newest_kept;
    bit kept = 0;
    lane_ops[lane].delete();
    lane_tokens[lane].delete();
    lane_token_slots[lane].delete();
    lane_lpn[lane] = lpn_t'($urandom);
    for (int unsigned index = 0; index < count; index++) begin
      op_t op;
      version += version_t'(1 + $urandom % 3);
      // Only data that exists can be lost, so a mark follows a write.
      op.trim = $urandom % 10 < 3;
      op.mark = op.trim && index > 0 && !lane_ops[lane][index-1].trim && $urandom % 2 == 0;
      op.version = version;
      op.slot = ppa_t'($urandom % 32'h7FFF_FFFE);
      lane_ops[lane].push_back(op);
    end
    lane_stamp[lane] = lane_ops[lane][0].version - version_t'(1) +
        version_t'($urandom % (count + 2));
    foreach (lane_ops[lane][index]) begin
      if (lane_ops[lane][index].version <= lane_stamp[lane]) begin
        newest_kept = lane_ops[lane][index];
        kept = 1;
      end
    end
    if (!kept || (newest_kept.trim && !newest_kept.mark)) begin
      lane_entry[lane] = MM_ENTRY_UNMAPPED;
    end else if (newest_kept.trim) begin
      lane_entry[lane] = MM_ENTRY_UNC;
    end else begin
      lane_entry[lane] = '{wb: 1'b0, value: newest_kept.slot};
    end
    // Every write after the copy is scanned, and so is an older one now and then.
    foreach (lane_ops[lane][index]) begin
      op_t op = lane_ops[lane][index];
      if (!op.trim && (op.version > lane_stamp[lane] || $urandom % 3 == 0)) begin
        int unsigned place = $urandom % (lane_tokens[lane].size() + 1);
        lane_tokens[lane].insert(place,
                                 '{kind: TOKEN_DATA, id: lane_lpn[lane], version: op.version});
        lane_token_slots[lane].insert(place, op.slot);
      end
    end
    lane_history[lane] = histories_started++;
  endfunction

  function automatic token_t slot_token(int unsigned lane, ppa_t slot);
    foreach (lane_ops[lane][index]) begin
      if (!lane_ops[lane][index].trim && lane_ops[lane][index].slot == slot) begin
        return '{kind: TOKEN_DATA, id: lane_lpn[lane], version: lane_ops[lane][index].version};
      end
    end
    return '{kind: TOKEN_PAD, id: '0, version: '0};
  endfunction

  function automatic rebuild_judge_t history_question(int unsigned lane);
    rebuild_judge_t question;
    question = '0;
    question.ctx = ctx_t'(lane);
    question.slot = lane_token_slots[lane][0];
    question.token = lane_tokens[lane][0];
    question.entry = lane_entry[lane];
    question.target_ok = mm_entry_is_ppa(lane_entry[lane]);
    question.target = slot_token(lane, lane_entry[lane].value);
    question.stamp = lane_stamp[lane];
    // Without the trim input the later trim step alone must hold the trims.
    foreach (lane_ops[lane][index]) begin
      if (lane_ops[lane][index].trim && lane_ops[lane][index].version > lane_stamp[lane] &&
          !no_trim_input) begin
        question.trim_valid = 1'b1;
        question.trim = lane_ops[lane][index].version;
      end
    end
    return question;
  endfunction

  function automatic void finish_history(int unsigned lane);
    op_t newest;
    entry_t expected;
    foreach (lane_ops[lane][index]) begin
      op_t op = lane_ops[lane][index];
      bit  older_data;
      older_data = !mm_entry_is_ppa(lane_entry[lane]) ||
          slot_token(lane, lane_entry[lane].value).version < op.version;
      if (op.trim && op.version > lane_stamp[lane] && older_data) begin
        lane_entry[lane] = op.mark ? MM_ENTRY_UNC : MM_ENTRY_UNMAPPED;
      end
    end
    newest = lane_ops[lane][lane_ops[lane].size()-1];
    if (!newest.trim) expected = '{wb: 1'b0, value: newest.slot};
    else expected = newest.mark ? MM_ENTRY_UNC : MM_ENTRY_UNMAPPED;
    if (lane_entry[lane] != expected) begin
      fail($sformatf(
           "history %0d: entry %h after the rebuild, expected %h",
           lane_history[lane],
           lane_entry[lane],
           expected
           ));
    end
    histories_done++;
  endfunction

  // Starts the next history on a lane. A history without scanned tokens is finished at once.
  function automatic void next_history(int unsigned lane);
    while (histories_started < histories) begin
      start_history(lane);
      if (lane_tokens[lane].size() > 0) break;
      finish_history(lane);
    end
  endfunction

  // DRIVER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      judge_valid <= 1'b0;
      judge <= '0;
    end else begin
      if (judge_valid && judge_ready) judge_valid <= 1'b0;
      if ((!judge_valid || judge_ready) && ($urandom % 100) < valid_percent) begin
        if (!histories_mode && answers + expected_queue.size() < questions) begin
          rebuild_judge_t question;
          question = random_question();
          judge_valid <= 1'b1;
          judge <= question;
          expected_queue.push_back('{ctx: question.ctx, slot: question.slot,
                                   entry: question.entry, verdict: rule(question)});
        end else if (histories_mode) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (!lane_waiting[lane] && lane_tokens[lane].size() > 0) begin
              rebuild_judge_t question;
              question = history_question(lane);
              judge_valid <= 1'b1;
              judge <= question;
              lane_waiting[lane] = 1;
              expected_queue.push_back('{ctx: question.ctx, slot: question.slot,
                                       entry: question.entry, verdict: rule(question)});
              break;
            end
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    verdict_ready <= ($urandom % 100) < ready_percent;
  end

  // CHECKER
  always @(posedge clk) begin
    if (rst_n && verdict_valid && verdict_ready) begin
      if (expected_queue.size() == 0) begin
        fail("verdict with no question");
      end else begin
        rebuild_verdict_t expected;
        expected = expected_queue.pop_front();
        if (verdict != expected) begin
          fail($sformatf(
               "verdict %0d for ctx %0d, expected %0d (fields %h, expected %h)",
               verdict.verdict,
               verdict.ctx,
               expected.verdict,
               verdict,
               expected
               ));
        end
        verdicts_seen[verdict.verdict]++;
        answers++;
        if (histories_mode) begin
          int unsigned lane;
          lane = int'(verdict.ctx);
          if (verdict.verdict != VERDICT_KEEP) begin
            lane_entry[lane] = '{wb: 1'b0, value: verdict.slot};
            history_applies++;
          end
          void'(lane_tokens[lane].pop_front());
          void'(lane_token_slots[lane].pop_front());
          lane_waiting[lane] = 0;
          if (lane_tokens[lane].size() == 0) begin
            finish_history(lane);
            next_history(lane);
          end
        end
      end
    end
  end

  // TEST
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("test=%s", test)) test = "unnamed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("questions=%d", questions)) questions = 0;
    if (!$value$plusargs("histories=%d", histories)) histories = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
    if (!$value$plusargs("valid=%d", valid_percent)) valid_percent = 100;
    process::self().srandom(seed);
    void'($urandom(seed));
    histories_mode = histories > 0;
    no_trim_input = $test$plusargs("no_trim_input");

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (histories_mode) begin
      for (int unsigned lane = 0; lane < LANES; lane++) next_history(lane);
    end

    limit = 200 * longint'(questions + histories * 10) + 1000;
    for (longint unsigned cycle = 0; cycle < limit; cycle++) begin
      @(posedge clk);
      if (!histories_mode && answers == questions) break;
      if (histories_mode && histories_done >= histories) break;
    end
    repeat (10) @(posedge clk);

    if (!histories_mode && answers != questions) begin
      fail($sformatf("%0d of %0d questions answered", answers, questions));
    end
    if (histories_mode && histories_done != histories) begin
      fail($sformatf("%0d of %0d histories finished", histories_done, histories));
    end
    if (expected_queue.size() != 0) fail("questions left without a verdict");
    foreach (verdicts_seen[index]) begin
      if (verdicts_seen[index] < answers / 50) begin
        fail($sformatf("verdict %0d seen only %0d times", index, verdicts_seen[index]));
      end
    end
    $display("%s: %0d verdicts (keep %0d, empty %0d, newer %0d), %0d histories, %0d applied", test,
             answers, verdicts_seen[0], verdicts_seen[1], verdicts_seen[2], histories_done,
             history_applies);
    if (errors == 0 && u_dut.u_chk.failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors + u_dut.u_chk.failures);
    end
    $finish;
  end

endmodule
