// Formal harness of the map-entry update table around one tracked entry.
module mm_xlt_update_formal
  import mm_pkg::*;
#(
    localparam int unsigned CODE_W = 2,
    localparam int unsigned LINE_W = 1,
    localparam int unsigned LANE_W = 3,
    localparam logic [LANE_W-1:0] TRACK_LANE = 3'd5,  // lane of the tracked entry in its line
    localparam int unsigned OCCUPANCY = 3  // updates held in the table at once
) (
    input logic clk,

    // FREE INPUTS
    input logic                          alloc_valid,
    input xlt_op_e                       alloc_op,
    input logic    [         CODE_W-1:0] alloc_value_code,
    input logic    [         CODE_W-1:0] alloc_expected_code,
    input logic    [         LINE_W-1:0] alloc_line,
    input logic    [         LANE_W-1:0] alloc_lane,
    input logic                          ring_update_valid,
    input logic    [MM_XLT_UPDATE_W-1:0] ring_update_slot,
    input logic    [         CODE_W-1:0] ring_update_code,
    input logic                          unpin_accept,
    input logic                          retire_valid,
    input logic    [MM_XLT_UPDATE_W-1:0] retire_slot,
    input logic                          blk_xlt_delta_afull,
    input logic                          xlt_dram_aw_ready,
    input logic                          xlt_dram_w_ready,
    input logic                          dram_xlt_b_valid,
    input logic    [MM_XLT_UPDATE_W-1:0] dram_xlt_b_id,
    input logic    [         CODE_W-1:0] dram_init_code
);

  localparam int unsigned SLOTS = MM_XLT_UPDATES;
  localparam int unsigned SLOT_W = MM_XLT_UPDATE_W;
  localparam int unsigned KEY_W = MM_CSLOT_W + MM_MAP_INDEX_W;

  // SMALL VALUE DOMAIN
  // Entries, keys and lines are drawn from a few values so that collisions are common.
  // A write-buffer slot and a PPA share a value, so that a compare must look at the flag.
  function automatic entry_t code_entry(logic [CODE_W-1:0] code);
    unique case (code)
      2'd0:    return MM_ENTRY_UNMAPPED;
      2'd1:    return '{wb: 1'b1, value: MM_PPA_W'(1)};
      2'd2:    return '{wb: 1'b0, value: MM_PPA_W'(1)};
      default: return '{wb: 1'b0, value: MM_PPA_W'(2)};
    endcase
  endfunction

  xlt_req_t             alloc_req;
  logic     [KEY_W-1:0] alloc_key;
  entry_t               ring_update_entry;
  entry_t               dram_init;
  logic     [KEY_W-1:0] track_key;

  always_comb begin
    alloc_req          = '0;
    alloc_req.op       = alloc_op;
    alloc_req.src      = REQ_GC;
    alloc_req.value    = code_entry(alloc_value_code);
    alloc_req.expected = code_entry(alloc_expected_code);
  end

  assign alloc_key         = KEY_W'({alloc_line, alloc_lane});
  assign track_key         = KEY_W'({LINE_W'(0), TRACK_LANE});
  assign ring_update_entry = code_entry(ring_update_code);
  assign dram_init         = code_entry(dram_init_code);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // DUT
  logic       [MM_DRAM_ADDR_W-1:0] alloc_addr;
  logic       [        SLOT_W-1:0] alloc_slot;
  logic                            alloc_read;
  logic       [          SLOT_W:0] free_count;
  logic                            probe_hit;
  entry_t                          probe_entry;
  logic                            unpin_valid;
  logic       [        SLOT_W-1:0] unpin_slot;
  cslot_t                          unpin_cslot;
  xlt_rsp_t                        retire_rsp;
  logic                            xlt_blk_delta_valid;
  blk_delta_t                      xlt_blk_delta;
  logic                            xlt_dram_aw_valid;
  dram_a_t                         xlt_dram_aw;
  logic                            xlt_dram_w_valid;
  dram_w_t                         xlt_dram_w;
  dram_b_t                         dram_xlt_b;
  version_t                        version_counter;

  // One DRAM line holds eight entries, as in mm_xlt
  assign alloc_addr = MM_DRAM_ADDR_W'(alloc_key >> LANE_W) << 5;

  always_comb begin
    dram_xlt_b    = '0;
    dram_xlt_b.id = MM_DRAM_LID_W'(dram_xlt_b_id);
  end

  mm_xlt_update u_update (
      .clk                (clk),
      .rst_n              (rst_n),
      .alloc_valid        (alloc_valid),
      .alloc_req          (alloc_req),
      .alloc_key          (alloc_key),
      .alloc_addr         (alloc_addr),
      .alloc_slot         (alloc_slot),
      .alloc_read         (alloc_read),
      .free_count         (free_count),
      .probe_key          (track_key),
      .probe_hit          (probe_hit),
      .probe_entry        (probe_entry),
      .ring_update_valid  (ring_update_valid),
      .ring_update_slot   (ring_update_slot),
      .ring_update_entry  (ring_update_entry),
      .ring_tail          (fence_t'(0)),
      .unpin_valid        (unpin_valid),
      .unpin_slot         (unpin_slot),
      .unpin_cslot        (unpin_cslot),
      .unpin_accept       (unpin_accept),
      .retire_valid       (retire_valid),
      .retire_slot        (retire_slot),
      .retire_rsp         (retire_rsp),
      .xlt_blk_delta_valid(xlt_blk_delta_valid),
      .xlt_blk_delta      (xlt_blk_delta),
      .blk_xlt_delta_afull(blk_xlt_delta_afull),
      .xlt_dram_aw_valid  (xlt_dram_aw_valid),
      .xlt_dram_aw_ready  (xlt_dram_aw_ready),
      .xlt_dram_aw        (xlt_dram_aw),
      .xlt_dram_w_valid   (xlt_dram_w_valid),
      .xlt_dram_w_ready   (xlt_dram_w_ready),
      .xlt_dram_w         (xlt_dram_w),
      .dram_xlt_b_valid   (dram_xlt_b_valid),
      .dram_xlt_b         (dram_xlt_b),
      .version_set        (1'b0),
      .version_next       ('0),
      .version_take       (1'b0),
      .version_taken      (),
      .version_counter    (version_counter)
  );

  // TRACKED ENTRY
  logic [ KEY_W-1:0] key_q;
  logic [LANE_W-1:0] lane;
  logic              alloc_tracked;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      key_q <= track_key;
    end
  end

  assign lane          = key_q[LANE_W-1:0];
  assign alloc_tracked = alloc_valid && alloc_key == key_q;

  // SLOT BOOKKEEPING OF THE ENVIRONMENT
  logic    [SLOTS-1:0] read_pending_q;
  logic    [SLOTS-1:0] retire_pending_q;
  logic    [SLOTS-1:0] busy_q;
  logic    [SLOTS-1:0] tracked_slot_q;  // slot holds an update of the tracked entry
  logic    [SLOTS-1:0] ack_pending_q;
  logic    [SLOTS-1:0] ack_tracked_q;  // write landed on the tracked entry

  // DRAM WRITE SLAVE
  logic                aw_held_q;
  logic                w_held_q;
  dram_a_t             aw_held;
  dram_w_t             w_held;
  logic                aw_seen;
  logic                w_seen;
  dram_a_t             aw_now;
  dram_w_t             w_now;
  logic                write_lands;
  logic                write_hits;
  entry_t              dram_q;

  always_ff @(posedge clk) begin
    if (xlt_dram_aw_valid && xlt_dram_aw_ready) begin
      aw_held <= xlt_dram_aw;
    end
    if (xlt_dram_w_valid && xlt_dram_w_ready) begin
      w_held <= xlt_dram_w;
    end
  end

  assign aw_seen = aw_held_q || (xlt_dram_aw_valid && xlt_dram_aw_ready);
  assign w_seen = w_held_q || (xlt_dram_w_valid && xlt_dram_w_ready);
  assign aw_now = aw_held_q ? aw_held : xlt_dram_aw;
  assign w_now = w_held_q ? w_held : xlt_dram_w;
  assign write_lands = aw_seen && w_seen;
  assign write_hits  = write_lands && aw_now.addr == (MM_DRAM_ADDR_W'(key_q >> LANE_W) << 5) &&
      w_now.strb[lane*4+:4] == 4'hF;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      w_held_q  <= 1'b0;
      dram_q    <= dram_init;
    end else begin
      aw_held_q <= aw_seen && !write_lands;
      w_held_q  <= w_seen && !write_lands;
      if (write_hits) begin
        dram_q <= w_now.data[lane*MM_ENTRY_W+:MM_ENTRY_W];
      end
    end
  end

  // REFERENCE MAP ENTRY
  // Updates of one entry take effect in the order they enter the table.
  entry_t reference_q;
  entry_t reference_next;
  logic   reference_cas_ok;

  always_comb begin
    reference_cas_ok = alloc_req.op == XOP_CAS && reference_q == alloc_req.expected;
    unique case (alloc_req.op)
      XOP_WRITE: reference_next = alloc_req.value;
      XOP_TRIM:  reference_next = MM_ENTRY_UNMAPPED;
      default:   reference_next = reference_cas_ok ? alloc_req.value : reference_q;
    endcase
  end

  // Expected outcome of each update of the tracked entry, from the reference
  entry_t             expected_old_q                          [SLOTS];
  entry_t             expected_new_q                          [SLOTS];
  logic   [SLOTS-1:0] expected_cas_q;
  logic   [SLOTS-1:0] expected_ok_q;
  logic   [SLOTS-1:0] expected_write_q;
  logic   [SLOTS-1:0] landed_q;  // its map write reached DRAM

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reference_q      <= dram_init;
      read_pending_q   <= '0;
      retire_pending_q <= '0;
      busy_q           <= '0;
      tracked_slot_q   <= '0;
      ack_pending_q    <= '0;
      ack_tracked_q    <= '0;
      landed_q         <= '0;
    end else begin
      if (alloc_valid) begin
        busy_q[alloc_slot]         <= 1'b1;
        tracked_slot_q[alloc_slot] <= alloc_key == key_q;
        read_pending_q[alloc_slot] <= alloc_read;
      end
      if (alloc_tracked) begin
        reference_q <= reference_next;
      end
      if (alloc_valid) begin
        expected_old_q[alloc_slot]   <= reference_q;
        expected_new_q[alloc_slot]   <= reference_next;
        expected_cas_q[alloc_slot]   <= alloc_req.op == XOP_CAS;
        expected_ok_q[alloc_slot]    <= reference_cas_ok;
        expected_write_q[alloc_slot] <= alloc_req.op != XOP_CAS || reference_cas_ok;
        landed_q[alloc_slot]         <= 1'b0;
      end
      if (ring_update_valid) begin
        read_pending_q[ring_update_slot] <= 1'b0;
      end
      if (write_lands) begin
        landed_q[aw_now.id[SLOT_W-1:0]]      <= 1'b1;
        ack_pending_q[aw_now.id[SLOT_W-1:0]] <= 1'b1;
        ack_tracked_q[aw_now.id[SLOT_W-1:0]] <= write_hits;
      end
      if (dram_xlt_b_valid) begin
        ack_pending_q[dram_xlt_b_id] <= 1'b0;
      end
      if (unpin_accept) begin
        retire_pending_q[unpin_slot] <= 1'b1;
      end
      if (retire_valid) begin
        retire_pending_q[retire_slot] <= 1'b0;
        busy_q[retire_slot]           <= 1'b0;
        tracked_slot_q[retire_slot]   <= 1'b0;
      end
    end
  end

  // INPUT CONSTRAINTS
  // Admission keeps a free slot for each update (the harness holds up to OCCUPANCY), the pipeline
  // unpins only an offered slot and retires it later, the ring returns each line read once, and
  // DRAM answers each write once.
  always_comb begin
    if (rst_n) begin
      assume (!alloc_valid || free_count > 5'(SLOTS - OCCUPANCY));
      assume (!alloc_valid || alloc_req.op != XOP_LOOKUP);
      assume (!unpin_accept || unpin_valid);
      assume (!retire_valid || retire_pending_q[retire_slot]);
      assume (!(retire_valid && unpin_accept && retire_slot == unpin_slot));
      assume (!ring_update_valid || read_pending_q[ring_update_slot]);
      assume (!dram_xlt_b_valid || ack_pending_q[dram_xlt_b_id]);
      // A line read of the tracked entry returns what DRAM holds unless a write to it is unanswered
      if (ring_update_valid && tracked_slot_q[ring_update_slot] && !(|ack_tracked_q)) begin
        assume (ring_update_entry == dram_q);
      end
    end else begin
      assume (!alloc_valid);
      assume (!ring_update_valid);
      assume (!unpin_accept);
      assume (!retire_valid);
      assume (!dram_xlt_b_valid);
    end
  end

  // PROPERTIES
  logic              tracked_idle;
  logic [SLOT_W-1:0] write_slot;

  assign tracked_idle = !(|tracked_slot_q) && !(|ack_tracked_q);
  assign write_slot   = aw_now.id[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // A map write to the entry comes from an update of it that must write, with its new entry
      if (write_lands && tracked_slot_q[write_slot]) begin
        assert (write_hits);
      end
      if (write_hits) begin
        assert (tracked_slot_q[write_slot] && expected_write_q[write_slot]);
        assert (w_now.data[lane*MM_ENTRY_W+:MM_ENTRY_W] == expected_new_q[write_slot]);
      end

      // Each update of the entry answers with the entry it found and the swap outcome, and only
      // after its write, if it has one
      if (retire_valid && tracked_slot_q[retire_slot]) begin
        assert (retire_rsp.entry == expected_old_q[retire_slot]);
        assert (!expected_cas_q[retire_slot] || retire_rsp.cas_ok == expected_ok_q[retire_slot]);
        assert (landed_q[retire_slot] == expected_write_q[retire_slot]);
      end

      // Once every update of the entry has retired, DRAM holds the reference value
      if (tracked_idle) begin
        assert (dram_q == reference_q);
      end
    end
  end

endmodule
