// Journal records of mm_gtd, checked against the updates the model accepted. Records are
// acknowledged in order after a random delay, and no directory entry write may be offered to DRAM
// before the record of its change is acknowledged. Included in the harness, so it shares its model.

// JOURNAL MODEL
int unsigned gtd_journal_ready = 80;  // percent of cycles the journal takes a record
int unsigned gtd_ack_delay = 30;
int unsigned dir_records_expect[journal_event_t];
int unsigned dir_records_acked[journal_event_t];
journal_event_t gtd_ack_queue[$];
longint unsigned gtd_ack_due[$];
bit relocation_target[int unsigned];  // values a GC relocation writes without a record
longint unsigned dir_write_line;
bit dir_write_checked;
int unsigned dir_records_seen;
int unsigned dir_writes_checked;
bit fence_waiting;
int unsigned fences_asked;
int unsigned fences_answered;
int unsigned fences_dropped;  // by a reset before their answer

function automatic void journal_model_reset();
  dir_records_expect.delete();
  dir_records_acked.delete();
  gtd_ack_queue.delete();
  gtd_ack_due.delete();
  relocation_target.delete();
  dir_write_checked = 0;
endfunction

// A lost record carries the map page and the version counter instead of the lost entry
function automatic journal_event_t dir_record(journal_kind_e kind, int unsigned mpn,
                                              int unsigned ppa);
  journal_dir_t payload = '{mpn: mpn_t'(mpn), ppa: ppa_t'(ppa)};
  journal_unc_t lost = '{map: 1'b1, id: MM_LPN_W'(mpn), version: MODEL_VERSION};
  if (kind == JR_MAP_LOST) return '{kind: kind, payload: MM_JOURNAL_PAYLOAD_W'(lost)};
  return '{kind: kind, payload: MM_JOURNAL_PAYLOAD_W'(payload)};
endfunction

function automatic void expect_dir_record(journal_kind_e kind, int unsigned mpn,
                                          int unsigned ppa);
  journal_event_t key = dir_record(kind, mpn, ppa);
  dir_records_expect[key] = dir_records_expect.exists(key) ? dir_records_expect[key] + 1 : 1;
endfunction

function automatic bit journal_busy();
  return gtd_ack_queue.size() != 0 || gtd_ckpt_event_valid || fence_waiting;
endfunction

// WRITE FENCE
// A fence now and then, as the start acknowledge of a checkpoint sends it. The fence checker bound
// to the writer checks each answer against the record writes answered so far.
always @(posedge clk) begin
  ckpt_gtd_fence <= 1'b0;
  if (!rst_n) begin
    if (fence_waiting) fences_dropped++;
    fence_waiting = 0;
  end else begin
    if (gtd_ckpt_fenced) begin
      `CHECK(fence_waiting, ("fence answered that was not asked for"))
      fence_waiting = 0;
      fences_answered++;
    end
    if (!fence_waiting && $urandom_range(499) == 0) begin
      ckpt_gtd_fence <= 1'b1;
      fence_waiting = 1;
      fences_asked++;
    end
  end
end

always @(posedge clk) begin
  ckpt_gtd_event_ack <= 1'b0;
  gtd_ckpt_event_ready <= $urandom_range(99) < gtd_journal_ready;
  if (!rst_n) begin
    gtd_ckpt_event_ready <= 1'b0;
  end else begin
    if (gtd_ckpt_event_valid && gtd_ckpt_event_ready) begin
      automatic journal_event_t key = gtd_ckpt_event;
      automatic longint unsigned due = cycle + 1 + $urandom_range(gtd_ack_delay);
      `CHECK(key.kind == JR_DIR_DELTA || key.kind == JR_MAP_LOST,
             ("directory record of kind %0d", key.kind))
      `CHECK(dir_records_expect.exists(key) && dir_records_expect[key] != 0,
             ("directory record %s payload %h not expected", key.kind.name(), key.payload))
      if (dir_records_expect.exists(key) && dir_records_expect[key] != 0) begin
        dir_records_expect[key]--;
      end
      if (gtd_ack_due.size() != 0 && gtd_ack_due[$] >= due) due = gtd_ack_due[$] + 1;
      gtd_ack_queue.push_back(key);
      gtd_ack_due.push_back(due);
      dir_records_seen++;
    end
    if (gtd_ack_due.size() != 0 && gtd_ack_due[0] <= cycle) begin
      automatic journal_event_t key = gtd_ack_queue.pop_front();
      void'(gtd_ack_due.pop_front());
      ckpt_gtd_event_ack <= 1'b1;
      dir_records_acked[key] = dir_records_acked.exists(key) ? dir_records_acked[key] + 1 : 1;
    end

    // Checked when the beat of an entry write is first offered, which is never after its address
    if (gtd_dram_aw_valid && gtd_dram_aw.len == '0) dir_write_line = gtd_dram_aw.addr >> 5;
    if (gtd_dram_w_valid && gtd_dram_w.strb != '1 && !dir_write_checked) begin
      automatic int unsigned word = 0;
      automatic int unsigned value;
      automatic int unsigned mpn;
      automatic journal_event_t key;
      for (int w = 0; w < 8; w++) if (gtd_dram_w.strb[w*4]) word = w;
      value = int'(gtd_dram_w.data[word*32+:MM_PPA_W]);
      mpn = int'((dir_write_line - (DIR_BASE >> 5)) * 8 + word);
      // A format fill writes the never-written value, which no entry write carries
      if (!relocation_target.exists(value) && value != int'(MM_PPA_UNMAPPED)) begin
        key = (value == int'(MM_PPA_MAP_LOST)) ? dir_record(JR_MAP_LOST, mpn, 0) :
            dir_record(JR_DIR_DELTA, mpn, value);
        if (value == int'(MM_PPA_MAP_LOST)) begin
          // The lost record names the entry it replaced, so any acknowledged one of the page fits
          foreach (dir_records_acked[candidate]) begin
            if (candidate.kind == JR_MAP_LOST && int'(candidate.payload[78:48]) == mpn &&
                dir_records_acked[candidate] != 0) begin
              key = candidate;
            end
          end
        end
        `CHECK(dir_records_acked.exists(key) && dir_records_acked[key] != 0,
               ("entry %h of map page %0d offered to DRAM before its record was acknowledged",
                value, mpn))
        if (dir_records_acked.exists(key) && dir_records_acked[key] != 0) dir_records_acked[key]--;
        dir_writes_checked++;
      end
      dir_write_checked = 1;
    end
    if (gtd_dram_w_valid && gtd_dram_w_ready) dir_write_checked = 0;
  end
end
