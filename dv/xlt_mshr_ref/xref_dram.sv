// DRAM model serving the map-cache clients, with random latency and test holds.
module xref_dram
  import mm_pkg::*;
#(
    parameter int unsigned CACHE_SLOTS = MM_CACHE_SLOTS,
    parameter logic [MM_DRAM_ADDR_W-1:0] CACHE_BASE = 40'h40_0000_0000
) (
    input logic clk,
    input logic rst_n,

    // XLT CLIENT
    input  logic    xlt_dram_ar_valid,
    output logic    xlt_dram_ar_ready,
    input  dram_a_t xlt_dram_ar,
    output logic    dram_xlt_r_valid,
    output dram_r_t dram_xlt_r,
    input  logic    xlt_dram_aw_valid,
    output logic    xlt_dram_aw_ready,
    input  dram_a_t xlt_dram_aw,
    input  logic    xlt_dram_w_valid,
    output logic    xlt_dram_w_ready,
    input  dram_w_t xlt_dram_w,
    output logic    dram_xlt_b_valid,
    output dram_b_t dram_xlt_b,

    // MSHR CLIENT
    input  logic    mshr_dram_ar_valid,
    output logic    mshr_dram_ar_ready,
    input  dram_a_t mshr_dram_ar,
    output logic    dram_mshr_r_valid,
    output dram_r_t dram_mshr_r,
    input  logic    mshr_dram_aw_valid,
    output logic    mshr_dram_aw_ready,
    input  dram_a_t mshr_dram_aw,
    input  logic    mshr_dram_w_valid,
    output logic    mshr_dram_w_ready,
    input  dram_w_t mshr_dram_w,
    output logic    dram_mshr_b_valid,
    output dram_b_t dram_mshr_b
);

  localparam int CLIENTS = 2;
  localparam longint SLOT_BYTES = 16384;

  typedef struct {
    longint seq;
    longint order;
    int id;
    longint line;
    int beats;
    longint due;
    bit hold_serve;
    bit hold_return;
    bit served;
    int slot;
  } read_t;

  typedef struct {
    longint seq;
    int id;
    longint line;
    int beats;
    longint due;
    bit hold;
    int slot;
  } write_t;

  typedef struct {
    int id;
    longint line;
    int beats;
  } aw_t;

  typedef struct {
    int id;
    int slot;
  } response_t;

  // KNOBS SET BY THE TEST
  int read_latency_min = 10;
  int read_latency_max = 60;
  int write_latency_min = 10;
  int write_latency_max = 60;
  int stall_percent = 0;
  int slow_read_percent = 0;  // reads that take 400 to 1500 cycles
  // A hold is armed for a byte range and catches up to count requests that fall in it.
  int hold_serve_count = 0;
  longint hold_serve_lo = 0;
  longint hold_serve_hi = 0;
  int hold_return_count = 0;
  longint hold_return_lo = 0;
  longint hold_return_hi = 0;
  int hold_write_count = 0;
  longint hold_write_lo = 0;
  longint hold_write_hi = 0;

  // STATE
  logic [255:0] memory[longint];
  logic [255:0] read_data[longint];
  logic [31:0] write_strobe[longint];
  read_t reads[CLIENTS][$];
  write_t writes[CLIENTS][$];
  aw_t aw_queue[CLIENTS][$];
  dram_w_t w_queue[CLIENTS][$];
  response_t b_queue[CLIENTS][$];
  response_t b_current[CLIENTS];
  int xlt_reads_out[int];
  int fill_writes_out[int];
  bit flash_fill[int];
  longint xlt_ar_open[longint];
  longint xlt_ar_count = 0;
  longint next_sequence = 0;
  longint cycle = 0;
  int errors = 0;
  int r_index[CLIENTS];
  int r_beat[CLIENTS];
  bit r_busy[CLIENTS];
  bit b_busy[CLIENTS];
  longint reads_done = 0;
  longint writes_done = 0;

  // CHANNEL VIEWS
  logic ar_valid[CLIENTS];
  dram_a_t ar[CLIENTS];
  logic aw_valid[CLIENTS];
  dram_a_t aw[CLIENTS];
  logic w_valid[CLIENTS];
  dram_w_t w[CLIENTS];
  logic ar_ready[CLIENTS];
  logic aw_ready[CLIENTS];
  logic w_ready[CLIENTS];
  logic r_valid[CLIENTS];
  dram_r_t r[CLIENTS];
  logic b_valid[CLIENTS];
  dram_b_t b[CLIENTS];

  always_comb begin
    ar_valid[0] = xlt_dram_ar_valid;
    ar[0] = xlt_dram_ar;
    aw_valid[0] = xlt_dram_aw_valid;
    aw[0] = xlt_dram_aw;
    w_valid[0] = xlt_dram_w_valid;
    w[0] = xlt_dram_w;
    ar_valid[1] = mshr_dram_ar_valid;
    ar[1] = mshr_dram_ar;
    aw_valid[1] = mshr_dram_aw_valid;
    aw[1] = mshr_dram_aw;
    w_valid[1] = mshr_dram_w_valid;
    w[1] = mshr_dram_w;
  end

  assign xlt_dram_ar_ready = ar_ready[0];
  assign xlt_dram_aw_ready = aw_ready[0];
  assign xlt_dram_w_ready = w_ready[0];
  assign dram_xlt_r_valid = r_valid[0];
  assign dram_xlt_r = r[0];
  assign dram_xlt_b_valid = b_valid[0];
  assign dram_xlt_b = b[0];
  assign mshr_dram_ar_ready = ar_ready[1];
  assign mshr_dram_aw_ready = aw_ready[1];
  assign mshr_dram_w_ready = w_ready[1];
  assign dram_mshr_r_valid = r_valid[1];
  assign dram_mshr_r = r[1];
  assign dram_mshr_b_valid = b_valid[1];
  assign dram_mshr_b = b[1];

  // MEMORY ACCESS
  function automatic logic [255:0] garbage(longint line);
    logic [255:0] value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = 32'(line * 32'h9E37_79B9 + word * 32'h85EB_CA6B) ^ 32'h5A5A_1234;
    end
    return value;
  endfunction

  function automatic logic [255:0] peek(longint line);
    if (memory.exists(line)) return memory[line];
    return garbage(line);
  endfunction

  function automatic void poke(longint line, logic [255:0] value);
    memory[line] = value;
  endfunction

  function automatic int slot_of(longint line);
    longint offset;
    offset = line * 32 - longint'(CACHE_BASE);
    if (offset < 0 || offset >= longint'(CACHE_SLOTS) * SLOT_BYTES) return -1;
    return int'(offset / SLOT_BYTES);
  endfunction

  function automatic bit catch_hold(longint line, ref int count, input longint lo, longint hi);
    if (count > 0 && line * 32 >= lo && line * 32 < hi) begin
      count--;
      return 1;
    end
    return 0;
  endfunction

  function automatic int random_between(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  // FILL FENCE
  // A flash fill of a slot is in progress from its read request until its status.
  function automatic void flash_fill_begin(int slot);
    if (xlt_reads_out.exists(slot) && xlt_reads_out[slot] > 0) begin
      $error("fill_fence: flash fill of slot %0d starts with %0d entry reads of it outstanding",
             slot, xlt_reads_out[slot]);
      errors++;
    end
    flash_fill[slot] = 1;
  endfunction

  function automatic void flash_fill_end(int slot);
    flash_fill.delete(slot);
  endfunction

  function automatic bit fill_busy(int slot);
    return flash_fill.exists(slot) || (fill_writes_out.exists(slot) && fill_writes_out[slot] > 0);
  endfunction

  // Oldest entry read still outstanding, as a next_sequence number of accepted entry reads.
  function automatic longint oldest_xlt_read();
    longint key;
    if (xlt_ar_open.first(key)) return key;
    return xlt_ar_count;
  endfunction

  function automatic void release_holds();
    hold_serve_count  = 0;
    hold_return_count = 0;
    hold_write_count  = 0;
    for (int client = 0; client < CLIENTS; client++) begin
      foreach (reads[client][index]) begin
        reads[client][index].hold_serve  = 0;
        reads[client][index].hold_return = 0;
      end
      foreach (writes[client][index]) writes[client][index].hold = 0;
    end
  endfunction

  function automatic int held_reads();
    int count = 0;
    for (int client = 0; client < CLIENTS; client++) begin
      foreach (reads[client][index]) begin
        if (reads[client][index].hold_serve || reads[client][index].hold_return) count++;
      end
    end
    return count;
  endfunction

  function automatic int held_writes();
    int count = 0;
    for (int client = 0; client < CLIENTS; client++) begin
      foreach (writes[client][index]) if (writes[client][index].hold) count++;
    end
    return count;
  endfunction

  function automatic int outstanding_ids(int client);
    bit ids[int];
    foreach (reads[client][index]) ids[reads[client][index].id] = 1;
    return ids.num();
  endfunction

  function automatic bit quiet();
    for (int client = 0; client < CLIENTS; client++) begin
      if (reads[client].size() != 0 || writes[client].size() != 0 || aw_queue[client].size() != 0
          || w_queue[client].size() != 0 || b_queue[client].size() != 0 || r_busy[client]
          || b_busy[client])
        return 0;
    end
    return 1;
  endfunction

  // CHANNEL PROCESS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < CLIENTS; client++) begin
        reads[client].delete();
        writes[client].delete();
        aw_queue[client].delete();
        w_queue[client].delete();
        b_queue[client].delete();
        ar_ready[client] <= 0;
        aw_ready[client] <= 0;
        w_ready[client] <= 0;
        r_valid[client] <= 0;
        b_valid[client] <= 0;
        r[client] <= '0;
        b[client] <= '0;
        r_busy[client] = 0;
        b_busy[client] = 0;
        r_beat[client] = 0;
      end
      xlt_reads_out.delete();
      fill_writes_out.delete();
      flash_fill.delete();
      xlt_ar_open.delete();
      read_data.delete();
    end else begin
      cycle++;
      for (int client = 0; client < CLIENTS; client++) begin
        // BEAT SAMPLED THIS EDGE
        if (r_busy[client]) begin
          if (r_beat[client] == reads[client][r_index[client]].beats - 1) begin
            read_t done;
            done = reads[client][r_index[client]];
            if (client == 0) begin
              xlt_ar_open.delete(done.order);
              if (done.slot >= 0) xlt_reads_out[done.slot]--;
            end
            for (int beat = 0; beat < done.beats; beat++) read_data.delete(done.seq * 256 + beat);
            reads[client].delete(r_index[client]);
            r_busy[client] = 0;
            reads_done++;
          end else begin
            r_beat[client]++;
          end
        end
        if (b_busy[client]) begin
          b_busy[client] = 0;
          if (b_current[client].slot >= 0) fill_writes_out[b_current[client].slot]--;
        end

        // ACCEPTED REQUESTS
        if (ar_valid[client] && ar_ready[client]) begin
          read_t entry;
          entry.seq = next_sequence++;
          entry.id = int'(ar[client].id);
          entry.line = longint'(ar[client].addr) >> 5;
          entry.beats = int'(ar[client].len) + 1;
          entry.due = cycle + random_between(read_latency_min, read_latency_max);
          if (($urandom % 100) < slow_read_percent) entry.due = cycle + random_between(400, 1500);
          entry.hold_serve = client == 0 &&
              catch_hold(entry.line, hold_serve_count, hold_serve_lo, hold_serve_hi);
          entry.hold_return = client == 0 &&
              catch_hold(entry.line, hold_return_count, hold_return_lo, hold_return_hi);
          entry.served = 0;
          entry.slot = slot_of(entry.line);
          if (ar[client].addr[4:0] != 0) begin
            $error("dram: client %0d read address %h is not 32-byte aligned", client,
                   ar[client].addr);
            errors++;
          end
          if (client == 0) begin
            xlt_ar_open[xlt_ar_count] = 1;
            entry.order = xlt_ar_count;
            xlt_ar_count++;
            if (entry.slot >= 0) begin
              if (!xlt_reads_out.exists(entry.slot)) xlt_reads_out[entry.slot] = 0;
              xlt_reads_out[entry.slot]++;
              if (fill_busy(entry.slot)) begin
                $error("fill_fence: entry read of slot %0d (address %h) while the slot is filling",
                       entry.slot, ar[client].addr);
                errors++;
              end
            end
          end else begin
            entry.order = -1;
          end
          reads[client].push_back(entry);
          if (outstanding_ids(client) > (client == 0 ? MM_READS_XLT : MM_READS_MSHR)) begin
            $error("dram: client %0d has %0d read ids outstanding, above its budget", client,
                   outstanding_ids(client));
            errors++;
          end
        end
        if (aw_valid[client] && aw_ready[client]) begin
          aw_t entry;
          entry.id = int'(aw[client].id);
          entry.line = longint'(aw[client].addr) >> 5;
          entry.beats = int'(aw[client].len) + 1;
          aw_queue[client].push_back(entry);
          if (client == 1 && slot_of(entry.line) >= 0) begin
            int slot;
            slot = slot_of(entry.line);
            if (xlt_reads_out.exists(slot) && xlt_reads_out[slot] > 0) begin
              $error("fill_fence: fill write to slot %0d with %0d entry reads of it outstanding",
                     slot, xlt_reads_out[slot]);
              errors++;
            end
            if (!fill_writes_out.exists(slot)) fill_writes_out[slot] = 0;
            fill_writes_out[slot]++;
          end
          if (client == 0 && slot_of(entry.line) >= 0 && fill_busy(slot_of(entry.line))) begin
            $error("fill_fence: entry write to slot %0d while the slot is filling", slot_of(
                   entry.line));
            errors++;
          end
        end
        if (w_valid[client] && w_ready[client]) w_queue[client].push_back(w[client]);

        // WRITE BURSTS COMPLETE
        while (aw_queue[client].size() != 0 && w_queue[client].size() >= aw_queue[client][0].beats)
        begin
          aw_t head;
          write_t entry;
          longint key;
          head = aw_queue[client].pop_front();
          entry.seq = next_sequence++;
          entry.id = head.id;
          entry.line = head.line;
          entry.beats = head.beats;
          entry.due = cycle + random_between(write_latency_min, write_latency_max);
          entry.hold = client == 0 &&
              catch_hold(head.line, hold_write_count, hold_write_lo, hold_write_hi);
          entry.slot = slot_of(head.line);
          for (int beat = 0; beat < head.beats; beat++) begin
            dram_w_t data;
            data = w_queue[client].pop_front();
            if (data.last != (beat == head.beats - 1)) begin
              $error("dram: client %0d write beat %0d of %0d has last %0b", client, beat,
                     head.beats, data.last);
              errors++;
            end
            key = entry.seq * 256 + beat;
            read_data[key] = data.data;
            write_strobe[key] = data.strb;
          end
          writes[client].push_back(entry);
        end

        // SERVE READS (data is taken from memory at this point)
        foreach (reads[client][index]) begin
          if (!reads[client][index].served) begin
            bit blocked;
            blocked = reads[client][index].due > cycle || reads[client][index].hold_serve;
            for (int older = 0; older < index; older++) begin
              if (reads[client][older].id == reads[client][index].id && !reads[client][older].served)
                blocked = 1;
            end
            if (!blocked) begin
              for (int beat = 0; beat < reads[client][index].beats; beat++) begin
                read_data[reads[client][index].seq*256+beat] =
                    peek(reads[client][index].line + beat);
              end
              reads[client][index].served = 1;
            end
          end
        end

        // SERVE WRITES
        for (int index = 0; index < writes[client].size(); index++) begin
          bit blocked;
          blocked = writes[client][index].due > cycle || writes[client][index].hold;
          for (int older = 0; older < index; older++) begin
            if (writes[client][older].id == writes[client][index].id) blocked = 1;
          end
          if (!blocked) begin
            write_t entry;
            entry = writes[client][index];
            for (int beat = 0; beat < entry.beats; beat++) begin
              logic [255:0] data;
              logic [ 31:0] strobe;
              logic [255:0] value;
              data   = read_data[entry.seq*256+beat];
              strobe = write_strobe[entry.seq*256+beat];
              value  = peek(entry.line + beat);
              for (int byte_index = 0; byte_index < 32; byte_index++) begin
                if (strobe[byte_index]) value[byte_index*8+:8] = data[byte_index*8+:8];
              end
              poke(entry.line + beat, value);
              read_data.delete(entry.seq * 256 + beat);
              write_strobe.delete(entry.seq * 256 + beat);
            end
            begin
              response_t response;
              response.id   = entry.id;
              response.slot = client == 1 ? entry.slot : -1;
              b_queue[client].push_back(response);
            end
            writes[client].delete(index);
            writes_done++;
            index--;
          end
        end

        // RETURN READ DATA
        if (!r_busy[client]) begin
          for (int index = 0; index < reads[client].size(); index++) begin
            bit blocked;
            blocked = !reads[client][index].served || reads[client][index].hold_return;
            for (int older = 0; older < index; older++) begin
              if (reads[client][older].id == reads[client][index].id) blocked = 1;
            end
            if (!blocked) begin
              r_busy[client]  = 1;
              r_index[client] = index;
              r_beat[client]  = 0;
              break;
            end
          end
        end
        if (r_busy[client]) begin
          dram_r_t beat;
          read_t   entry;
          entry = reads[client][r_index[client]];
          beat.id = MM_DRAM_LID_W'(entry.id);
          beat.data = read_data[entry.seq*256+r_beat[client]];
          beat.resp = 2'b00;
          beat.last = r_beat[client] == entry.beats - 1;
          r_valid[client] <= 1;
          r[client] <= beat;
        end else begin
          r_valid[client] <= 0;
        end

        // WRITE RESPONSES
        if (b_queue[client].size() != 0) begin
          dram_b_t response;
          b_current[client] = b_queue[client].pop_front();
          response.id = MM_DRAM_LID_W'(b_current[client].id);
          response.resp = 2'b00;
          b_valid[client] <= 1;
          b[client] <= response;
          b_busy[client] = 1;
        end else begin
          b_valid[client] <= 0;
        end

        // RANDOM STALLS
        ar_ready[client] <= ($urandom % 100) >= stall_percent;
        aw_ready[client] <= ($urandom % 100) >= stall_percent;
        w_ready[client]  <= ($urandom % 100) >= stall_percent;
      end
    end
  end

endmodule
