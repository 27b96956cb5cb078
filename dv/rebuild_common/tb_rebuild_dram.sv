// DRAM model of the rebuild benches: reads in order, writes applied late and in order.
module tb_rebuild_dram
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic    ar_valid,
    output logic    ar_ready,
    input  dram_a_t ar,
    output logic    r_valid,
    output dram_r_t r,

    input  logic    aw_valid,
    output logic    aw_ready,
    input  dram_a_t aw,
    input  logic    w_valid,
    output logic    w_ready,
    input  dram_w_t w,
    output logic    b_valid,
    output dram_b_t b
);

  // SETTINGS
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned r_gap_percent = 0;
  int unsigned read_latency = 40;
  int unsigned write_latency = 40;  // most cycles a write waits before it lands

  logic [MM_DRAM_DATA_W-1:0] memory[longint unsigned];
  int unsigned errors = 0;
  longint unsigned now = 0;
  longint unsigned reads = 0;
  longint unsigned writes = 0;

  dram_a_t read_queue[$];
  longint unsigned read_time[$];
  int unsigned beat_in_burst = 0;
  dram_a_t aw_queue[$];
  dram_w_t w_queue[$];
  dram_a_t write_address[$];
  dram_w_t write_data[$];
  longint unsigned write_time[$];

  function automatic logic [MM_DRAM_DATA_W-1:0] peek(longint unsigned address);
    return memory.exists(address) ? memory[address] : '0;
  endfunction

  function automatic void poke(longint unsigned address, logic [MM_DRAM_DATA_W-1:0] data);
    memory[address] = data;
  endfunction

  function automatic bit quiet();
    return read_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
        write_address.size() == 0;
  endfunction

  always @(posedge clk) begin
    ar_ready <= ($urandom % 100) < ar_ready_percent;
    aw_ready <= ($urandom % 100) < aw_ready_percent;
    w_ready  <= ($urandom % 100) < w_ready_percent;
  end

  // READS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid <= 1'b0;
      r <= '0;
      beat_in_burst = 0;
    end else begin
      now++;
      if (ar_valid && ar_ready) begin
        if (ar.addr % 32 != 0) begin
          $error("read address 0x%0h not beat aligned", ar.addr);
          errors++;
        end
        read_queue.push_back(ar);
        read_time.push_back(now + read_latency / 2 + $urandom % (read_latency / 2 + 1));
        reads++;
      end
      r_valid <= 1'b0;
      if (read_queue.size() > 0 && read_time[0] <= now && ($urandom % 100) >= r_gap_percent) begin
        longint unsigned address;
        address = read_queue[0].addr + beat_in_burst * 32;
        r_valid <= 1'b1;
        r.id <= read_queue[0].id;
        r.resp <= 2'b00;
        r.data <= peek(address);
        r.last <= beat_in_burst == int'(read_queue[0].len);
        if (beat_in_burst == int'(read_queue[0].len)) begin
          beat_in_burst = 0;
          void'(read_queue.pop_front());
          void'(read_time.pop_front());
        end else begin
          beat_in_burst++;
        end
      end
    end
  end

  // WRITES
  // A write lands at a random time after both halves arrived, in the order of its id, and its
  // response follows. A read served meanwhile sees the line before the write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        if (aw.len != 0 || aw.addr % 32 != 0) begin
          $error("write at 0x%0h of %0d beats", aw.addr, aw.len + 1);
          errors++;
        end
        aw_queue.push_back(aw);
      end
      if (w_valid && w_ready) begin
        if (!w.last) begin
          $error("write beat without last");
          errors++;
        end
        w_queue.push_back(w);
      end
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        write_address.push_back(aw_queue.pop_front());
        write_data.push_back(w_queue.pop_front());
        write_time.push_back(now + $urandom % (write_latency + 1));
      end
      b_valid <= 1'b0;
      if (write_address.size() > 0 && write_time[0] <= now) begin
        dram_a_t address;
        dram_w_t data;
        logic [MM_DRAM_DATA_W-1:0] line;
        address = write_address.pop_front();
        data = write_data.pop_front();
        void'(write_time.pop_front());
        line = peek(address.addr);
        for (int lane = 0; lane < MM_DRAM_STRB_W; lane++) begin
          if (data.strb[lane]) line[lane*8+:8] = data.data[lane*8+:8];
        end
        poke(address.addr, line);
        b_valid <= 1'b1;
        b.id <= address.id;
        b.resp <= 2'b00;
        writes++;
      end
    end
  end

endmodule
