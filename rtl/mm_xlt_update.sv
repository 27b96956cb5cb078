// Table of map-entry updates in flight, from line read to write response.
module mm_xlt_update
  import mm_pkg::*;
#(
    localparam int unsigned SLOTS  = MM_XLT_UPDATES,
    localparam int unsigned SLOT_W = MM_XLT_UPDATE_W,
    localparam int unsigned KEY_W  = MM_CSLOT_W + MM_MAP_INDEX_W
) (
    input logic clk,
    input logic rst_n,

    // ALLOCATION FROM THE LAST STAGE
    input  logic                          alloc_valid,
    input  xlt_req_t                      alloc_req,
    input  logic     [         KEY_W-1:0] alloc_key,
    input  logic     [MM_DRAM_ADDR_W-1:0] alloc_addr,
    output logic     [        SLOT_W-1:0] alloc_slot,
    output logic                          alloc_read,
    output logic     [          SLOT_W:0] free_count,

    // LOOKUP BYPASS
    input  logic   [KEY_W-1:0] probe_key,
    output logic               probe_hit,
    output entry_t             probe_entry,

    // LINE READ RETURN
    input logic                ring_update_valid,
    input logic   [SLOT_W-1:0] ring_update_slot,
    input entry_t              ring_update_entry,
    input fence_t              ring_tail,

    // PIN RELEASE AND RETIREMENT
    output logic                  unpin_valid,
    output logic     [SLOT_W-1:0] unpin_slot,
    output cslot_t                unpin_cslot,
    input  logic                  unpin_accept,
    input  logic                  retire_valid,
    input  logic     [SLOT_W-1:0] retire_slot,
    output xlt_rsp_t              retire_rsp,

    // VALID-COUNT DELTAS
    output logic       xlt_blk_delta_valid,
    output blk_delta_t xlt_blk_delta,
    input  logic       blk_xlt_delta_afull,

    // DRAM WRITE CHANNELS
    output logic    xlt_dram_aw_valid,
    input  logic    xlt_dram_aw_ready,
    output dram_a_t xlt_dram_aw,
    output logic    xlt_dram_w_valid,
    input  logic    xlt_dram_w_ready,
    output dram_w_t xlt_dram_w,
    input  logic    dram_xlt_b_valid,
    input  dram_b_t dram_xlt_b,

    input  logic     version_set,     // from the rebuild, before any stamp
    input  version_t version_next,
    input  logic     version_take,    // a write-back takes a version of its own
    output version_t version_taken,   // the version it takes in this cycle
    output version_t version_counter  // last version stamped
);

  typedef enum logic [2:0] {
    SLOT_FREE   = 3'd0,
    SLOT_READ   = 3'd1,  // line read in flight
    SLOT_WAIT   = 3'd2,  // behind an earlier update of the same entry
    SLOT_APPLY  = 3'd3,  // old entry known
    SLOT_WRITE  = 3'd4,  // new entry known, write not issued
    SLOT_ACK    = 3'd5,  // write issued
    SLOT_DONE   = 3'd6,  // finished, pin release not yet issued
    SLOT_RETIRE = 3'd7   // pin release in the pipeline
  } slot_state_e;

  slot_state_e                      state_q           [SLOTS];
  logic        [         KEY_W-1:0] key_q             [SLOTS];
  logic        [         SLOTS-1:0] next_valid_q;
  logic        [        SLOT_W-1:0] next_q            [SLOTS];
  xlt_req_t                         req_q             [SLOTS];
  logic        [MM_DRAM_ADDR_W-1:0] addr_q            [SLOTS];
  entry_t                           old_q             [SLOTS];
  entry_t                           new_q             [SLOTS];
  version_t                         version_q         [SLOTS];
  logic        [         SLOTS-1:0] cas_ok_q;
  fence_t                           fence_q           [SLOTS];

  logic        [         SLOTS-1:0] free_vector;
  logic        [         SLOTS-1:0] tail_vector;
  logic        [         SLOTS-1:0] apply_vector;
  logic        [         SLOTS-1:0] write_vector;
  logic        [         SLOTS-1:0] done_vector;
  logic        [         SLOTS-1:0] probe_vector;
  logic                             free_any;
  logic                             tail_any;
  logic        [        SLOT_W-1:0] tail_slot;
  logic                             apply_any;
  logic        [        SLOT_W-1:0] apply_slot;
  logic                             write_any;
  logic        [        SLOT_W-1:0] write_slot;
  logic                             done_any;
  logic        [         SLOTS-1:0] unused_onehot     [    5];
  logic                             unused_fields;

  // apply step
  logic                             apply_fire;
  xlt_req_t                         apply_req;
  entry_t                           apply_old;
  entry_t                           apply_new;
  logic                             apply_cas_ok;
  logic                             apply_writes;
  logic                             apply_stamps;
  version_t                         version_counter_q;
  blk_delta_t                       apply_delta;

  // write issue
  logic                             write_busy_q;
  logic                             aw_pending_q;
  logic                             w_pending_q;
  dram_a_t                          aw_q;
  dram_w_t                          w_q;
  logic                             write_start;
  logic        [        SLOT_W-1:0] b_slot;

  // chain finish seen in the same cycle as a new update joins it
  logic                             tail_finishing;
  entry_t                           tail_final;

  // SLOT SELECTION
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_vector[slot] = state_q[slot] == SLOT_FREE;
      tail_vector[slot]  = state_q[slot] != SLOT_FREE && !next_valid_q[slot] &&
          key_q[slot] == alloc_key;
      apply_vector[slot] = state_q[slot] == SLOT_APPLY;
      write_vector[slot] = state_q[slot] == SLOT_WRITE;
      done_vector[slot] = state_q[slot] == SLOT_DONE;
      probe_vector[slot] = (state_q[slot] == SLOT_WRITE || state_q[slot] == SLOT_ACK) &&
          key_q[slot] == probe_key;
    end
  end

  mm_prio_enc #(
      .WIDTH(SLOTS)
  ) u_free_enc (
      .request(free_vector),
      .valid  (free_any),
      .index  (alloc_slot),
      .onehot (unused_onehot[0])
  );

  mm_prio_enc #(
      .WIDTH(SLOTS)
  ) u_tail_enc (
      .request(tail_vector),
      .valid  (tail_any),
      .index  (tail_slot),
      .onehot (unused_onehot[1])
  );

  mm_prio_enc #(
      .WIDTH(SLOTS)
  ) u_apply_enc (
      .request(apply_vector),
      .valid  (apply_any),
      .index  (apply_slot),
      .onehot (unused_onehot[2])
  );

  mm_prio_enc #(
      .WIDTH(SLOTS)
  ) u_write_enc (
      .request(write_vector),
      .valid  (write_any),
      .index  (write_slot),
      .onehot (unused_onehot[3])
  );

  mm_prio_enc #(
      .WIDTH(SLOTS)
  ) u_done_enc (
      .request(done_vector),
      .valid  (done_any),
      .index  (unpin_slot),
      .onehot (unused_onehot[4])
  );

  always_comb begin
    free_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_count = free_count + (SLOT_W + 1)'(free_vector[slot]);
    end
  end

  assign alloc_read = !tail_any;

  // LOOKUP BYPASS
  always_comb begin
    probe_hit   = |probe_vector;
    probe_entry = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (probe_vector[slot]) begin
        probe_entry = new_q[slot];
      end
    end
  end

  // APPLY
  assign apply_fire = apply_any && !blk_xlt_delta_afull;
  assign apply_req  = req_q[apply_slot];
  assign apply_old  = old_q[apply_slot];

  always_comb begin
    apply_new    = apply_old;
    apply_cas_ok = 1'b0;
    apply_stamps = 1'b0;
    apply_delta  = '0;
    apply_delta.count = 3'd1;
    unique case (apply_req.op)
      XOP_WRITE: begin
        apply_new    = apply_req.value;
        apply_stamps = 1'b1;
      end
      XOP_TRIM: begin
        apply_new    = MM_ENTRY_UNMAPPED;
        apply_stamps = 1'b1;
      end
      XOP_CAS: begin
        apply_cas_ok = apply_old == apply_req.expected;
        if (apply_cas_ok) begin
          apply_new = apply_req.value;
        end
        // A mark of lost data takes a version, so that the journal can order it against the
        // tokens of the LPN as it does a trim
        apply_stamps = apply_cas_ok && (apply_req.value == MM_ENTRY_UNC);
      end
      default: ;
    endcase
    // A swap of the rebuild over a slot that the recount left out takes nothing from it
    if (apply_stamps || apply_cas_ok) begin
      apply_delta.dec_valid = mm_entry_is_ppa(apply_old) &&
          !(apply_req.op == XOP_CAS && apply_req.uncounted);
      apply_delta.dec_ppa   = apply_old.value;
    end
    if (apply_cas_ok) begin
      apply_delta.inc_valid = mm_entry_is_ppa(apply_new);
      apply_delta.inc_ppa   = apply_new.value;
    end
  end

  assign apply_writes = apply_stamps || apply_cas_ok;
  assign version_counter = version_counter_q;

  // VERSION COUNTER
  // A write-back that takes a version in the cycle of a stamping update gets the one after it
  logic     stamp_now;
  version_t version_plus_one;
  version_t version_plus_two;

  assign stamp_now = apply_fire && apply_stamps;
  assign version_plus_one = version_counter_q + version_t'(1);
  assign version_plus_two = version_counter_q + version_t'(2);
  assign version_taken = stamp_now ? version_plus_two : version_plus_one;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      version_counter_q <= '0;
    end else if (version_set) begin
      version_counter_q <= version_next - version_t'(1);
    end else if (stamp_now && version_take) begin
      version_counter_q <= version_plus_two;
    end else if (stamp_now || version_take) begin
      version_counter_q <= version_plus_one;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_blk_delta_valid <= 1'b0;
    end else begin
      xlt_blk_delta_valid <= apply_fire && (apply_delta.dec_valid || apply_delta.inc_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (apply_fire) begin
      xlt_blk_delta <= apply_delta;
    end
  end

  // WRITE ISSUE
  assign write_start = !write_busy_q && write_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_busy_q <= 1'b0;
      aw_pending_q <= 1'b0;
      w_pending_q  <= 1'b0;
    end else if (write_start) begin
      write_busy_q <= 1'b1;
      aw_pending_q <= 1'b1;
      w_pending_q  <= 1'b1;
    end else if (write_busy_q) begin
      if (xlt_dram_aw_ready) begin
        aw_pending_q <= 1'b0;
      end
      if (xlt_dram_w_ready) begin
        w_pending_q <= 1'b0;
      end
      if ((!aw_pending_q || xlt_dram_aw_ready) && (!w_pending_q || xlt_dram_w_ready)) begin
        write_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write_start) begin
      aw_q.id   <= MM_DRAM_LID_W'(write_slot);
      aw_q.addr <= addr_q[write_slot];
      aw_q.len  <= '0;
      w_q.data  <= {(MM_DRAM_DATA_W / MM_ENTRY_W) {new_q[write_slot]}};
      w_q.strb  <= MM_DRAM_STRB_W'(4'hF) << (key_q[write_slot][2:0] * 4);
      w_q.last  <= 1'b1;
    end
  end

  assign xlt_dram_aw_valid = write_busy_q && aw_pending_q;
  assign xlt_dram_aw       = aw_q;
  assign xlt_dram_w_valid  = write_busy_q && w_pending_q;
  assign xlt_dram_w        = w_q;
  assign b_slot            = SLOT_W'(dram_xlt_b.id);

  // CHAIN FINISH IN THIS CYCLE
  always_comb begin
    tail_finishing = 1'b0;
    tail_final     = new_q[tail_slot];
    if (state_q[tail_slot] == SLOT_DONE || state_q[tail_slot] == SLOT_RETIRE) begin
      tail_finishing = 1'b1;
    end else if (dram_xlt_b_valid && b_slot == tail_slot) begin
      tail_finishing = 1'b1;
    end else if (apply_fire && apply_slot == tail_slot && !apply_writes) begin
      tail_finishing = 1'b1;
      tail_final     = apply_new;
    end
  end

  // SLOT STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        state_q[slot] <= SLOT_FREE;
      end
      next_valid_q <= '0;
    end else begin
      // line read returned
      if (ring_update_valid) begin
        state_q[ring_update_slot] <= SLOT_APPLY;
      end

      // applied
      if (apply_fire) begin
        state_q[apply_slot] <= apply_writes ? SLOT_WRITE : SLOT_DONE;
        if (!apply_writes && next_valid_q[apply_slot]) begin
          state_q[next_q[apply_slot]] <= SLOT_APPLY;
        end
      end

      // write issued and acknowledged
      if (write_start) begin
        state_q[write_slot] <= SLOT_ACK;
      end
      if (dram_xlt_b_valid) begin
        state_q[b_slot] <= SLOT_DONE;
        if (next_valid_q[b_slot]) begin
          state_q[next_q[b_slot]] <= SLOT_APPLY;
        end
      end

      // pin release issued, then retired
      if (unpin_accept) begin
        state_q[unpin_slot] <= SLOT_RETIRE;
      end
      if (retire_valid) begin
        state_q[retire_slot]      <= SLOT_FREE;
        next_valid_q[retire_slot] <= 1'b0;
      end

      // new update
      if (alloc_valid) begin
        next_valid_q[alloc_slot] <= 1'b0;
        if (!tail_any) begin
          state_q[alloc_slot] <= SLOT_READ;
        end else begin
          next_valid_q[tail_slot] <= 1'b1;
          state_q[alloc_slot] <= tail_finishing ? SLOT_APPLY : SLOT_WAIT;
        end
      end
    end
  end

  // SLOT DATA
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      key_q[alloc_slot]  <= alloc_key;
      req_q[alloc_slot]  <= alloc_req;
      addr_q[alloc_slot] <= alloc_addr;
      if (tail_any) begin
        next_q[tail_slot] <= alloc_slot;
        old_q[alloc_slot] <= tail_final;
      end
    end
    if (ring_update_valid) begin
      old_q[ring_update_slot] <= ring_update_entry;
    end
    if (apply_fire) begin
      new_q[apply_slot]     <= apply_new;
      cas_ok_q[apply_slot]  <= apply_cas_ok;
      version_q[apply_slot] <= apply_stamps ? version_plus_one : '0;
      if (!apply_writes) begin
        fence_q[apply_slot] <= ring_tail;
        if (next_valid_q[apply_slot]) begin
          old_q[next_q[apply_slot]] <= apply_new;
        end
      end
    end
    if (dram_xlt_b_valid) begin
      fence_q[b_slot] <= ring_tail;
      if (next_valid_q[b_slot]) begin
        old_q[next_q[b_slot]] <= new_q[b_slot];
      end
    end
  end

  // Admission keeps a free slot for every update, and writes always succeed
  assign unused_fields = ^{free_any, apply_req.src, apply_req.ctx, apply_req.lpn, dram_xlt_b.resp};

  // PIN RELEASE AND RESPONSE
  assign unpin_valid   = done_any;
  assign unpin_cslot   = key_q[unpin_slot][KEY_W-1-:MM_CSLOT_W];

  always_comb begin
    retire_rsp         = '0;
    retire_rsp.op      = req_q[retire_slot].op;
    retire_rsp.src     = req_q[retire_slot].src;
    retire_rsp.ctx     = req_q[retire_slot].ctx;
    retire_rsp.lpn     = req_q[retire_slot].lpn;
    retire_rsp.entry   = old_q[retire_slot];
    retire_rsp.version = version_q[retire_slot];
    retire_rsp.cas_ok  = cas_ok_q[retire_slot];
    retire_rsp.fence   = fence_q[retire_slot];
  end

endmodule
