// Translation-pipeline model of the rebuild benches: a map with lookups and compare-and-swaps.
module tb_rebuild_xlt
  import mm_pkg::*;
#(
    parameter int unsigned CREDITS = MM_XLT_CREDITS_GC
) (
    input logic clk,
    input logic rst_n,

    input  logic     req_valid,
    output logic     req_ready,
    input  xlt_req_t req,
    output logic     rsp_valid,
    output xlt_rsp_t rsp
);

  // SETTINGS
  int unsigned ready_percent = 100;
  int unsigned latency_min = 4;
  int unsigned latency_max = 60;

  // STATE
  entry_t map[lpn_t];
  int unsigned errors = 0;
  longint unsigned now = 0;
  longint unsigned lookups = 0;
  longint unsigned swaps = 0;
  longint unsigned swaps_won = 0;
  int unsigned in_flight = 0;
  int unsigned in_flight_max = 0;
  int unsigned lookups_of[lpn_t];

  // A request is applied to the map when its answer leaves, so answers may overtake each other.
  xlt_req_t pending[$];
  longint unsigned pending_time[$];

  // Entries the bench changes between a lookup and its swap, as another token would
  entry_t interfere_entry[lpn_t];

  // Map changes in order, for the benches that follow the valid counts. A swap that won is kept
  // as it was asked for, and an interfering change as a write from the old entry to the new one.
  xlt_req_t changes[$];

  function automatic entry_t entry_of(lpn_t lpn);
    return map.exists(lpn) ? map[lpn] : MM_ENTRY_UNMAPPED;
  endfunction

  always @(posedge clk) begin
    req_ready <= ($urandom % 100) < ready_percent;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp <= '0;
    end else begin
      now++;
      if (req_valid && req_ready) begin
        if (req.src != REQ_GC) begin
          $error("request from requester %0d, expected the GC contexts", req.src);
          errors++;
        end
        if (req.op != XOP_LOOKUP && req.op != XOP_CAS) begin
          $error("operation %0d during the rebuild", req.op);
          errors++;
        end
        pending.push_back(req);
        pending_time.push_back(now + latency_min + $urandom % (latency_max - latency_min + 1));
        in_flight++;
        if (in_flight > in_flight_max) in_flight_max = in_flight;
        if (in_flight > CREDITS) begin
          $error("%0d requests in flight, more than the %0d credits", in_flight, CREDITS);
          errors++;
        end
      end
      rsp_valid <= 1'b0;
      begin
        int chosen;
        chosen = -1;
        foreach (pending[index]) begin
          if (pending_time[index] <= now) begin
            chosen = index;
            break;
          end
        end
        if (chosen >= 0) begin
          xlt_req_t taken;
          xlt_rsp_t answer;
          taken = pending[chosen];
          pending.delete(chosen);
          pending_time.delete(chosen);
          in_flight--;
          answer = '0;
          answer.op = taken.op;
          answer.src = taken.src;
          answer.ctx = taken.ctx;
          answer.lpn = taken.lpn;
          answer.entry = entry_of(taken.lpn);
          if (taken.op == XOP_LOOKUP) begin
            lookups++;
            lookups_of[taken.lpn] = lookups_of.exists(taken.lpn) ? lookups_of[taken.lpn] + 1 : 1;
            if (interfere_entry.exists(taken.lpn)) begin
              xlt_req_t change = '0;
              change.op = XOP_WRITE;
              change.lpn = taken.lpn;
              change.expected = entry_of(taken.lpn);
              change.value = interfere_entry[taken.lpn];
              changes.push_back(change);
              map[taken.lpn] = interfere_entry[taken.lpn];
              interfere_entry.delete(taken.lpn);
            end
          end else if (taken.op == XOP_CAS) begin
            swaps++;
            if (answer.entry == taken.expected) begin
              map[taken.lpn] = taken.value;
              answer.cas_ok  = 1'b1;
              changes.push_back(taken);
              swaps_won++;
            end
          end
          rsp_valid <= 1'b1;
          rsp <= answer;
        end
      end
    end
  end

  function automatic bit quiet();
    return pending.size() == 0;
  endfunction

endmodule
