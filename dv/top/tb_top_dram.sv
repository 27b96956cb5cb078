// AXI4 DRAM slave with random latency and stalls on every channel.
module tb_top_dram
  import mm_pkg::*;
  import tb_top_pkg::*;
  import tb_top_journal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                      awvalid,
    output logic                      awready,
    input  logic [  MM_DRAM_ID_W-1:0] awid,
    input  logic [MM_DRAM_ADDR_W-1:0] awaddr,
    input  logic [               7:0] awlen,
    input  logic [               2:0] awsize,
    input  logic [               1:0] awburst,
    input  logic                      wvalid,
    output logic                      wready,
    input  logic [MM_DRAM_DATA_W-1:0] wdata,
    input  logic [MM_DRAM_STRB_W-1:0] wstrb,
    input  logic                      wlast,
    output logic                      bvalid,
    input  logic                      bready,
    output logic [  MM_DRAM_ID_W-1:0] bid,
    output logic [               1:0] bresp,
    input  logic                      arvalid,
    output logic                      arready,
    input  logic [  MM_DRAM_ID_W-1:0] arid,
    input  logic [MM_DRAM_ADDR_W-1:0] araddr,
    input  logic [               7:0] arlen,
    input  logic [               2:0] arsize,
    input  logic [               1:0] arburst,
    output logic                      rvalid,
    input  logic                      rready,
    output logic [  MM_DRAM_ID_W-1:0] rid,
    output logic [MM_DRAM_DATA_W-1:0] rdata,
    output logic [               1:0] rresp,
    output logic                      rlast
);

  typedef struct {
    logic [MM_DRAM_ID_W-1:0] id;
    longint unsigned due;
    longint unsigned line_addr;
    line_t data[$];  // sampled when the address is accepted
  } read_t;

  typedef struct {
    logic [MM_DRAM_ID_W-1:0] id;
    longint unsigned line_addr;
    int unsigned beats;
  } burst_t;

  typedef struct {
    logic [MM_DRAM_ID_W-1:0] id;
    longint unsigned due;
    longint unsigned records[$];  // watched 16-byte record slots the burst wrote
    longint unsigned journal[$];  // numbers of the journal records the burst wrote
    bit root;  // a beat of the watched range carried a root record
  } response_t;

  read_t reads[$];
  burst_t bursts[$];
  line_t wbeat_data[$];
  logic [MM_DRAM_STRB_W-1:0] wbeat_strb[$];
  logic wbeat_last[$];
  response_t responses[$];
  read_t current;
  bit current_busy;
  int unsigned current_beat;
  int unsigned reads_outstanding;
  longint unsigned reads_total;
  longint unsigned writes_total;
  longint unsigned outstanding_sum;  // reads outstanding, summed over cycles
  longint unsigned root_held_cycles;  // cycles in which a held root response was due

  function automatic longint unsigned latency(logic [MM_DRAM_ID_W-1:0] id, bit is_read);
    int unsigned spread;
    longint unsigned value;
    spread = dram_latency_spread;
    value  = dram_latency_mean - spread + ($urandom % (2 * spread + 1));
    if (is_read) value += dram_read_skew[id[MM_DRAM_ID_W-1-:MM_DRAM_CLIENT_W]];
    return value;
  endfunction

  // Reads of one id leave in order, so only the oldest read of each id may start
  function automatic int pick_read();
    bit seen[logic [MM_DRAM_ID_W-1:0]];
    int choice;
    choice = -1;
    foreach (reads[i]) begin
      if (!seen.exists(reads[i].id)) begin
        seen[reads[i].id] = 1;
        if (reads[i].due <= cycle) begin
          choice = i;
          break;
        end
      end
    end
    return choice;
  endfunction

  // Apply a burst once all its write beats are in. The queues are static so that the clocked
  // process this function is inlined into does not allocate them in every cycle.
  function automatic void drain_writes();
    burst_t burst;
    static longint unsigned records[$];
    static longint unsigned journal[$];
    static longint unsigned numbers[$];
    longint unsigned byte_addr;
    bit root;
    while (bursts.size() > 0 && wbeat_data.size() >= bursts[0].beats) begin
      burst = bursts.pop_front();
      records.delete();
      journal.delete();
      root = 0;
      for (int i = 0; i < burst.beats; i++) begin
        byte_addr = (burst.line_addr + i) << 5;
        if (byte_addr >= ack_watch_base && byte_addr < ack_watch_limit) begin
          // A slot written again, for example cleared ahead of the head and later given a
          // record, is acknowledged only by its new write response
          if (wbeat_strb[0][15:0] != 0) begin
            records.push_back(byte_addr >> 4);
            record_acked_at.delete(byte_addr >> 4);
          end
          if (wbeat_strb[0][31:16] != 0) begin
            records.push_back((byte_addr >> 4) + 1);
            record_acked_at.delete((byte_addr >> 4) + 1);
          end
          for (int h = 0; h < 2; h++) begin
            if (wbeat_strb[0][h*16+:16] != 0 && wbeat_data[0][h*128+124+:4] inside {4'd10, 4'd11})
            begin
              watched_records.push_back('{kind: wbeat_data[0][h*128+124+:4],
                                        payload: wbeat_data[0][h*128+8+:96], cycle: cycle});
              if (wbeat_data[0][h*128+124+:4] == 4'd11) root = 1;
            end
          end
        end
        if (wbeat_last[0] != (i == burst.beats - 1)) begin
          fail($sformatf(
               "DRAM: wlast %0d on beat %0d of a %0d-beat burst", wbeat_last[0], i, burst.beats));
        end
        dram_write(burst.line_addr + i, wbeat_data[0], wbeat_strb[0]);
        jw_beat(burst.line_addr + i, dram_read(burst.line_addr + i), wbeat_strb[0], numbers);
        foreach (numbers[n]) journal.push_back(numbers[n]);
        void'(wbeat_data.pop_front());
        void'(wbeat_strb.pop_front());
        void'(wbeat_last.pop_front());
      end
      responses.push_back('{id: burst.id, due: cycle + latency(burst.id, 0), records: records,
                          journal: journal, root: root});
      writes_total++;
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int choice;
    response_t response;
    read_t read;
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      reads.delete();
      bursts.delete();
      wbeat_data.delete();
      wbeat_strb.delete();
      wbeat_last.delete();
      responses.delete();
      current_busy = 0;
      reads_outstanding = 0;
    end else begin
      outstanding_sum += reads_outstanding;

      // ADDRESS AND DATA IN
      if (arvalid && arready) begin
        read.id = arid;
        read.due = cycle + latency(arid, 1);
        read.line_addr = araddr >> 5;
        read.data.delete();
        if (arsize != 3'd5 || arburst != 2'b01) fail("DRAM: read burst not INCR of 32 bytes");
        for (int i = 0; i <= int'(arlen); i++) read.data.push_back(dram_read((araddr >> 5) + i));
        reads.push_back(read);
        reads_outstanding++;
        reads_total++;
      end
      if (awvalid && awready) begin
        if (awsize != 3'd5 || awburst != 2'b01) fail("DRAM: write burst not INCR of 32 bytes");
        bursts.push_back('{id: awid, line_addr: awaddr >> 5, beats: int'(awlen) + 1});
      end
      if (wvalid && wready) begin
        wbeat_data.push_back(wdata);
        wbeat_strb.push_back(wstrb);
        wbeat_last.push_back(wlast);
      end
      drain_writes();

      // READ DATA OUT
      if (rvalid && rready) begin
        current_beat++;
        if (current_beat == current.data.size()) begin
          current_busy = 0;
          reads_outstanding--;
        end
      end
      if (!current_busy) begin
        choice = pick_read();
        if (choice >= 0) begin
          current = reads[choice];
          reads.delete(choice);
          // Half of the reads sample DRAM again at the first beat, since a read may see any
          // write that lands before its data leaves.
          if (chance(50)) begin
            foreach (current.data[i]) current.data[i] = dram_read(current.line_addr + i);
          end
          current_busy = 1;
          current_beat = 0;
        end
      end
      if (current_busy && !(rvalid && !rready) && !chance(dram_r_stall_percent)) begin
        rvalid <= 1'b1;
        rid <= current.id;
        rdata <= current.data[current_beat];
        rresp <= 2'b00;
        rlast <= (current_beat == current.data.size() - 1);
      end else if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
      end

      // WRITE RESPONSES OUT
      if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
        if (responses.size() > 0 && responses[0].due <= cycle && dram_hold_roots &&
            responses[0].root) begin
          root_held_cycles++;
        end else if (responses.size() > 0 && responses[0].due <= cycle && !chance(
                dram_b_stall_percent
            )) begin
          response = responses.pop_front();
          foreach (response.records[i]) record_acked_at[response.records[i]] = cycle + 1;
          jw_ack(response.journal, cycle + 1);
          bvalid <= 1'b1;
          bid <= response.id;
          bresp <= 2'b00;
        end
      end

      // READY STALLS
      arready <= !chance(dram_ar_stall_percent);
      awready <= !chance(dram_aw_stall_percent);
      wready  <= !chance(dram_w_stall_percent);
    end
  end

endmodule
