// Shared DRAM image, data-line formats and the reference model of the top-level bench.
package tb_top_pkg;
  import mm_pkg::*;

  typedef logic [MM_DRAM_DATA_W-1:0] line_t;

  // DATA LINE FORMAT
  // The first 32-byte line of a 4 KiB frame carries a marker, the LPN and a data id.
  localparam logic [31:0] MARK_DATA = 32'hDA7A_0001;  // written by the front end into a slot
  localparam logic [31:0] MARK_FLASH = 32'hF1A5_0001;  // written by the flash model on a read
  localparam logic [31:0] MARK_POISON = 32'hDEAD_BEEF;  // read frame not yet filled

  localparam longint unsigned VALUE_ZERO = 64'd0;
  localparam longint unsigned VALUE_UNC = 64'hFFFF_FFFF_FFFF_FFFF;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  function automatic line_t data_line(logic [31:0] mark, longint unsigned lpn,
                                      longint unsigned data_id, token_t token);
    line_t line;
    line = '0;
    line[255:224] = mark;
    line[223:192] = 32'(lpn);
    line[191:128] = data_id;
    line[80:0] = token;
    return line;
  endfunction

  // DRAM IMAGE
  line_t dram_mem[longint unsigned];
  longint unsigned fill_base;  // lines in [fill_base, fill_limit) read as all ones until written
  longint unsigned fill_limit;
  bit dram_garbage;  // after a power cut, lines never written since read as noise
  int unsigned garbage_seed;

  function automatic line_t garbage_line(longint unsigned line_addr);
    line_t line;
    longint unsigned state;
    state = line_addr * 64'h9E37_79B9_7F4A_7C15 + garbage_seed;
    for (int i = 0; i < 4; i++) begin
      state = state ^ (state >> 29);
      state = state * 64'hBF58_476D_1CE4_E5B9 + 1;
      line[i*64+:64] = state;
    end
    return line;
  endfunction

  longint unsigned kept_base[$];  // power-protected byte ranges, which read as before the cut
  longint unsigned kept_limit[$];

  function automatic line_t dram_read(longint unsigned line_addr);
    if (dram_mem.exists(line_addr)) return dram_mem[line_addr];
    if (line_addr >= fill_base && line_addr < fill_limit) return '1;
    if (dram_garbage) begin
      foreach (kept_base[i]) begin
        if ((line_addr << 5) >= kept_base[i] && (line_addr << 5) < kept_limit[i]) return '0;
      end
      return garbage_line(line_addr);
    end
    return '0;
  endfunction

  function automatic void dram_write(longint unsigned line_addr, line_t data,
                                     logic [MM_DRAM_STRB_W-1:0] strb);
    line_t value;
    value = dram_read(line_addr);
    for (int i = 0; i < MM_DRAM_STRB_W; i++) begin
      if (strb[i]) value[i*8+:8] = data[i*8+:8];
    end
    dram_mem[line_addr] = value;
  endfunction

  function automatic line_t frame_read(longint unsigned frame, int unsigned line_index = 0);
    return dram_read((frame << 7) + line_index);
  endfunction

  function automatic void frame_write(longint unsigned frame, line_t data,
                                      int unsigned line_index = 0);
    dram_mem[(frame<<7)+line_index] = data;
  endfunction

  // A power cut keeps the lines of the power-protected regions, given as byte ranges, and turns
  // every other line into noise.
  function automatic void dram_power_cut(longint unsigned keep_base[$],
                                         longint unsigned keep_limit[$]);
    line_t kept[longint unsigned];
    bit keep;
    foreach (dram_mem[line_addr]) begin
      keep = 0;
      foreach (keep_base[i]) begin
        if ((line_addr << 5) >= keep_base[i] && (line_addr << 5) < keep_limit[i]) keep = 1;
      end
      if (keep) kept[line_addr] = dram_mem[line_addr];
    end
    dram_mem = kept;
    kept_base = keep_base;
    kept_limit = keep_limit;
    fill_base = 0;
    fill_limit = 0;
    garbage_seed = $urandom;
    dram_garbage = 1;
  endfunction

  // WRITE RESPONSES OF WATCHED RECORDS
  // The DRAM model notes the cycle of the write response for each 16-byte record slot of the
  // watched byte range, so that a test can tell when a journal record became durable.
  longint unsigned ack_watch_base;
  longint unsigned ack_watch_limit;
  longint unsigned record_acked_at[longint unsigned];  // byte address / 16 -> cycle

  // Start and root records as they are written into the watched range, for the classes of a cut
  typedef struct {
    logic [3:0] kind;
    logic [95:0] payload;
    longint unsigned cycle;
  } watched_record_t;

  watched_record_t watched_records[$];

  // Software places tables in DRAM before start-up, so they go in through the back door
  function automatic void dram_put_words(longint unsigned byte_addr, logic [31:0] words[$]);
    line_t data;
    longint unsigned address;
    foreach (words[i]) begin
      address = byte_addr + 4 * i;
      data = '0;
      data[(address%32)*8+:32] = words[i];
      dram_write(address >> 5, data, MM_DRAM_STRB_W'(4'hF) << (address % 32));
    end
  endfunction

  function automatic logic [31:0] dram_word(longint unsigned byte_addr);
    line_t line;
    line = dram_read(byte_addr >> 5);
    return line[(byte_addr[4:2])*32+:32];
  endfunction

  // CYCLE COUNT AND ERRORS
  longint unsigned cycle;
  int unsigned error_count;

  function automatic void fail(string message);
    error_count++;
    $error("[%0d] %s", cycle, message);
  endfunction

  // REFERENCE MODEL
  // One record per write or trim of an LPN, plus the initial value at accept 0.
  typedef struct {
    longint unsigned value;
    longint unsigned accepted;
    longint unsigned done;
  } op_t;

  op_t lpn_ops[longint unsigned][$];
  longint unsigned unc_since[longint unsigned];  // map page -> cycle it became uncorrectable
  longint unsigned version_of[longint unsigned];  // data id -> version stamped by the block
  longint unsigned lpn_of[longint unsigned];  // data id -> LPN
  longint unsigned data_of_version[longint unsigned];
  longint unsigned programmed_at[longint unsigned];  // data id -> cycle its program finished
  bit cold_data[longint unsigned];  // data ids written by commands of the host-cold stream
  longint unsigned oldest_read_accept;  // kept by the front end, for pruning

  function automatic void model_reset();
    orphan_slots = 0;
    orphan_data.delete();
    lpn_ops.delete();
    unc_since.delete();
    version_of.delete();
    programmed_at.delete();
    cold_data.delete();
    lpn_of.delete();
    data_of_version.delete();
  endfunction

  function automatic void model_touch(longint unsigned lpn);
    longint unsigned mpn;
    if (lpn_ops.exists(lpn)) return;
    lpn_ops[lpn].push_back('{value: VALUE_ZERO, accepted: 0, done: 0});
    mpn = lpn >> 12;
    if (unc_since.exists(mpn)) begin
      lpn_ops[lpn].push_back('{value: VALUE_UNC, accepted: unc_since[mpn], done: unc_since[mpn]
                             });
    end
  endfunction

  // A write or trim accepted by the block; returns its index for model_done
  function automatic void model_accept(longint unsigned lpn, longint unsigned value);
    model_touch(lpn);
    lpn_ops[lpn].push_back('{value: value, accepted: cycle, done: NEVER});
  endfunction

  function automatic void model_done(longint unsigned lpn, longint unsigned value,
                                     longint unsigned accepted);
    int found;
    found = 0;
    foreach (lpn_ops[lpn][i]) begin
      if (lpn_ops[lpn][i].value == value && lpn_ops[lpn][i].accepted == accepted &&
          lpn_ops[lpn][i].done == NEVER) begin
        lpn_ops[lpn][i].done = cycle;
        found = 1;
        break;
      end
    end
    if (found == 0) fail($sformatf("model: no open operation for LPN %0d", lpn));
    model_prune(lpn);
  endfunction

  // Drop records that every present and future read must see overwritten. The scratch queues of
  // the model functions are static, because Verilator declares the locals of an inlined function
  // in the clocked process that calls it and would build and free them in every cycle.
  function automatic void model_prune(longint unsigned lpn);
    static op_t ops[$];
    bit keep;
    ops = lpn_ops[lpn];
    if (ops.size() < 3) return;
    lpn_ops[lpn].delete();
    foreach (ops[i]) begin
      keep = 1;
      foreach (ops[j]) begin
        if (ops[i].done != NEVER && ops[i].done < ops[j].accepted && ops[j].done != NEVER &&
            ops[j].done < oldest_read_accept) begin
          keep = 0;
        end
      end
      if (keep) lpn_ops[lpn].push_back(ops[i]);
    end
  endfunction

  // Values a read accepted at read_accepted and completed now may return
  function automatic void model_expected(longint unsigned lpn, longint unsigned read_accepted,
                                         longint unsigned read_done,
                                         ref longint unsigned values[$]);
    static op_t ops[$];
    bit hidden;
    values.delete();
    model_touch(lpn);
    ops = lpn_ops[lpn];
    foreach (ops[i]) begin
      if (ops[i].accepted >= read_done && ops[i].accepted != 0) continue;
      hidden = 0;
      foreach (ops[j]) begin
        if (ops[i].done != NEVER && ops[i].done < ops[j].accepted && ops[j].done != NEVER &&
            ops[j].done < read_accepted) begin
          hidden = 1;
        end
      end
      if (!hidden) values.push_back(ops[i].value);
    end
  endfunction

  function automatic bit model_check(longint unsigned lpn, longint unsigned value,
                                     longint unsigned read_accepted, string what);
    static longint unsigned values[$];
    string list;
    model_expected(lpn, read_accepted, cycle, values);
    foreach (values[i]) if (values[i] == value) return 1;
    list = "";
    foreach (values[i]) list = {list, $sformatf(" %0h", values[i])};
    fail($sformatf("%s: LPN %0d read value %0h, expected one of {%s }", what, lpn, value, list));
    return 0;
  endfunction

  // True when every read from now on must return data_id for the LPN: no write or trim of it is in
  // flight and the last one to complete wrote data_id. Only then is its last flash copy needed.
  function automatic bit model_only_value(longint unsigned lpn, longint unsigned data_id);
    static longint unsigned values[$];
    model_expected(lpn, cycle, NEVER, values);
    return values.size() == 1 && values[0] == data_id;
  endfunction

  // A map page read came back uncorrectable, so all its entries now hold the uncorrectable value.
  // The slots its entries pointed to stay counted as valid, which the audit must allow for.
  longint unsigned orphan_slots;
  longint unsigned orphan_data[$];  // data ids of those slots, gone once GC erases them

  function automatic void model_map_unc(longint unsigned mpn);
    op_t last;
    unc_since[mpn] = cycle;
    foreach (lpn_ops[lpn]) begin
      if ((lpn >> 12) == mpn) begin
        last = lpn_ops[lpn][0];
        foreach (lpn_ops[lpn][i]) begin
          if (lpn_ops[lpn][i].done != NEVER && lpn_ops[lpn][i].done >= last.done)
            last = lpn_ops[lpn][i];
        end
        if (last.value != VALUE_ZERO && last.value != VALUE_UNC && version_of.exists(
                last.value
            )) begin
          orphan_slots++;
          orphan_data.push_back(last.value);
        end
        lpn_ops[lpn].push_back('{value: VALUE_UNC, accepted: cycle, done: cycle});
      end
    end
  endfunction

  // The flash model learned the version of a data id from its program
  function automatic void model_version(longint unsigned data_id, longint unsigned lpn,
                                        longint unsigned version);
    static op_t ops[$];
    longint unsigned mine_accepted;
    longint unsigned mine_done;
    bit found;
    if (version_of.exists(data_id)) begin
      if (version_of[data_id] != version) begin
        fail($sformatf(
             "data id %0h programmed with versions %0d and %0d",
             data_id,
             version_of[data_id],
             version
             ));
      end
      return;
    end
    if (data_of_version.exists(version)) begin
      fail($sformatf(
           "version %0d stamped on data ids %0h and %0h", version, data_of_version[version], data_id
           ));
    end
    version_of[data_id] = version;
    data_of_version[version] = data_id;
    programmed_at[data_id] = cycle;
    lpn_of[data_id] = lpn;
    if (!lpn_ops.exists(lpn)) return;
    ops   = lpn_ops[lpn];
    found = 0;
    foreach (ops[i]) begin
      if (ops[i].value == data_id) begin
        mine_accepted = ops[i].accepted;
        mine_done = ops[i].done;
        found = 1;
      end
    end
    if (!found) return;
    foreach (ops[i]) begin
      if (ops[i].value == VALUE_ZERO || ops[i].value == VALUE_UNC || ops[i].value == data_id)
        continue;
      if (!version_of.exists(ops[i].value)) continue;
      if (ops[i].done != NEVER && ops[i].done < mine_accepted && version_of[ops[i].value] >= version)
        fail($sformatf(
             "LPN %0d: version %0d of a later write is not above %0d",
             lpn,
             version,
             version_of[ops[i].value]
             ));
      if (mine_done != NEVER && mine_done < ops[i].accepted && version_of[ops[i].value] <= version)
        fail($sformatf(
             "LPN %0d: version %0d of an earlier write is not below %0d",
             lpn,
             version,
             version_of[ops[i].value]
             ));
    end
  endfunction

  // A GC read of a data slot came back uncorrectable, so the entry of its LPN takes the
  // uncorrectable value (DR-07). Reads complete uncorrectable until the LPN is written or trimmed.
  function automatic void model_slot_unc(longint unsigned lpn);
    model_touch(lpn);
    lpn_ops[lpn].push_back('{value: VALUE_UNC, accepted: cycle, done: cycle});
  endfunction

  // POWER CUT
  // Once a flush has completed, every write and trim accepted before it must survive a cut, and
  // nothing more is promised. An update accepted after the last flush completed may therefore be
  // lost, so it keeps its value among those a read may return but no longer hides an older one.
  // Its accept cycle is set to 0 for that, as for the initial value, and an update in flight at
  // the cut is done at the cut.
  function automatic void model_power_cut(longint unsigned cut, longint unsigned flushed_before);
    foreach (lpn_ops[lpn]) begin
      foreach (lpn_ops[lpn][i]) begin
        if (lpn_ops[lpn][i].accepted == 0 || lpn_ops[lpn][i].value == VALUE_UNC) continue;
        if (lpn_ops[lpn][i].done == NEVER) lpn_ops[lpn][i].done = cut;
        if (lpn_ops[lpn][i].accepted >= flushed_before) lpn_ops[lpn][i].accepted = 0;
      end
    end
  endfunction

  // HISTORY FOR THE CHECKPOINT TESTS
  // With keep_history set, the front end notes the ring slot of each data id and the flash model
  // every data id programmed into each slot, so that entries of an old map-page copy can be named.
  bit keep_history;
  longint unsigned wb_slot_of_data[longint unsigned];

  // FLASH READ LOG
  longint unsigned flash_read_key[longint unsigned];  // frame -> slot of the last host read into it
  bit flash_unc_frame[longint unsigned];  // frames left unwritten by an injected failure

  // SETTINGS SHARED BY THE MODELS
  int unsigned cpl_stall_percent;
  int unsigned fw_stall_percent;
  int unsigned dram_ar_stall_percent;
  int unsigned dram_r_stall_percent;
  int unsigned dram_aw_stall_percent;
  int unsigned dram_w_stall_percent;
  int unsigned dram_b_stall_percent;
  int unsigned dram_latency_mean;
  int unsigned dram_latency_spread;
  int unsigned dram_read_skew[MM_DRAM_CLIENTS];  // extra read latency per client
  bit flash_fast;
  bit dram_hold_roots;  // write responses of beats that carry a root record wait while set

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage
