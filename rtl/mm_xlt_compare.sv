// Tag compare of one op in the translation pipeline, and the row change it makes.
module mm_xlt_compare
  import mm_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  xlt_kind_e                         kind,
    input  logic                              replay,
    input  xlt_op_e                           op,
    input  mpn_t                              mpn,
    input  logic          [    MM_CWAY_W-1:0] op_way,
    input  logic                              unc,
    input  tag_row_t                          row,
    input  logic          [              4:0] dirty_ways,
    input  logic          [MM_CACHE_WAYS-1:0] way_mask,      // ways a miss may take
    input  logic                              wb_credit_ok,
    input  logic                              sweep_only,    // only flush visits start write-backs
    input  logic                              miss_id_ok,
    output xlt_decision_t                     decision
);

  localparam int unsigned WAYS = MM_CACHE_WAYS;
  localparam int unsigned WAY_W = MM_CWAY_W;

  logic [ WAYS-1:0] match_vector;
  logic [ WAYS-1:0] invalid_vector;
  logic [ WAYS-1:0] clean_vector;
  logic [ WAYS-1:0] wb_vector;
  logic [ WAYS-1:0] busy_vector;
  logic [ WAYS-1:0] dirty_vector;
  logic [ WAYS-1:0] clean_rotated;
  logic             match_any;
  logic [WAY_W-1:0] match_way;
  logic             invalid_any;
  logic [WAY_W-1:0] invalid_way;
  logic             clean_any;
  logic [WAY_W-1:0] clean_rotated_way;
  logic [WAY_W-1:0] clean_way;
  logic             wb_any;
  logic             wb_allowed;
  logic [WAY_W-1:0] wb_way;
  logic [WAY_W-1:0] rotate_q;
  logic [  WAY_W:0] dirty_count;
  logic             over_threshold;
  logic             update;
  logic [ WAYS-1:0] unused_onehot     [4];

  assign update = kind == XLT_REQUEST && op != XOP_LOOKUP;

  always_comb begin
    dirty_count = '0;
    for (int way = 0; way < WAYS; way++) begin
      match_vector[way] = row[way].state != TAG_INVALID && row[way].mpn == mpn;
      invalid_vector[way] = way_mask[way] && row[way].state == TAG_INVALID;
      clean_vector[way] = way_mask[way] && row[way].state == TAG_RESIDENT && !row[way].dirty &&
          row[way].pin == '0;
      wb_vector[way] = row[way].state == TAG_RESIDENT && row[way].dirty && row[way].pin == '0;
      busy_vector[way]    = row[way].state == TAG_LOADING || row[way].state == TAG_WRITING ||
          (row[way].state == TAG_RESIDENT && row[way].pin != '0);
      dirty_vector[way] = row[way].state != TAG_INVALID && row[way].dirty;
      dirty_count = dirty_count + (WAY_W + 1)'(dirty_vector[way]);
    end
  end

  assign clean_rotated = (clean_vector >> rotate_q) | (clean_vector << (WAYS - 32'(rotate_q)));

  mm_prio_enc #(
      .WIDTH(WAYS)
  ) u_match_enc (
      .request(match_vector),
      .valid  (match_any),
      .index  (match_way),
      .onehot (unused_onehot[0])
  );

  mm_prio_enc #(
      .WIDTH(WAYS)
  ) u_invalid_enc (
      .request(invalid_vector),
      .valid  (invalid_any),
      .index  (invalid_way),
      .onehot (unused_onehot[1])
  );

  mm_prio_enc #(
      .WIDTH(WAYS)
  ) u_clean_enc (
      .request(clean_rotated),
      .valid  (clean_any),
      .index  (clean_rotated_way),
      .onehot (unused_onehot[2])
  );

  mm_prio_enc #(
      .WIDTH(WAYS)
  ) u_wb_enc (
      .request(wb_vector),
      .valid  (wb_any),
      .index  (wb_way),
      .onehot (unused_onehot[3])
  );

  assign clean_way = clean_rotated_way + rotate_q;
  assign over_threshold = 32'(dirty_count) > 32'(dirty_ways);
  assign wb_allowed = wb_credit_ok && !sweep_only;

  // Victims rotate over the clean ways so that one way is not evicted every time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rotate_q <= '0;
    end else begin
      rotate_q <= rotate_q + WAY_W'(1);
    end
  end

  always_comb begin
    tag_way_t current;
    logic     threshold_allowed;
    decision          = '0;
    threshold_allowed = 1'b0;
    current           = row[op_way];
    decision.hit_way  = match_way;
    decision.miss     = row[match_way].pin;
    decision.wb_way   = wb_way;
    decision.wb_mpn   = row[wb_way].mpn;
    unique case (kind)
      XLT_REQUEST: begin
        if (match_any && row[match_way].state != TAG_LOADING) begin
          decision.outcome = XLT_HIT;
          decision.map_hit = !replay;
          if (update) begin
            decision.modify             = 1'b1;
            decision.modify_way         = match_way;
            decision.modify_entry       = row[match_way];
            decision.modify_entry.pin   = row[match_way].pin + MM_PIN_W'(1);
            decision.modify_entry.dirty = 1'b1;
          end else begin
            threshold_allowed = 1'b1;
          end
        end else if (match_any) begin
          decision.outcome  = XLT_COALESCE;
          decision.map_miss = !replay;
          threshold_allowed = 1'b1;
        end else if ((invalid_any || clean_any) && miss_id_ok) begin
          decision.outcome            = XLT_TAKE;
          decision.map_miss           = !replay;
          decision.modify             = 1'b1;
          decision.modify_way         = invalid_any ? invalid_way : clean_way;
          decision.modify_entry.mpn   = mpn;
          decision.modify_entry.state = TAG_LOADING;
          decision.modify_entry.dirty = 1'b0;
          decision.modify_entry.pin   = '0;
        end else begin
          // No way can be taken: write back a dirty way if one is free of pins, and park on the
          // set only if some later tag change in the set is sure to retry the park.
          decision.outcome  = XLT_PARK;
          decision.map_miss = !replay;
          if (!(invalid_any || clean_any) && wb_any && wb_allowed) begin
            decision.wb_start           = 1'b1;
            decision.modify             = 1'b1;
            decision.modify_way         = wb_way;
            decision.modify_entry       = row[wb_way];
            decision.modify_entry.state = TAG_WRITING;
            decision.modify_entry.dirty = 1'b0;
          end
          decision.any_set = (invalid_any || clean_any) || !(decision.wb_start || |busy_vector);
        end
      end
      XLT_UNPIN_UPDATE, XLT_UNPIN: begin
        decision.modify           = 1'b1;
        decision.modify_way       = op_way;
        decision.modify_entry     = current;
        decision.modify_entry.pin = current.pin - MM_PIN_W'(1);
        if (current.pin == MM_PIN_W'(1) && current.state == TAG_RESIDENT) begin
          if (current.dirty && over_threshold && wb_allowed) begin
            decision.wb_start           = 1'b1;
            decision.wb_way             = op_way;
            decision.wb_mpn             = current.mpn;
            decision.modify_entry.state = TAG_WRITING;
            decision.modify_entry.dirty = 1'b0;
          end else begin
            decision.unpark = 1'b1;
          end
        end
      end
      XLT_SWEEP: begin
        decision.modify = 1'b0;
      end
      XLT_FILL_DONE: begin
        decision.modify             = 1'b1;
        decision.modify_way         = op_way;
        decision.modify_entry       = current;
        decision.modify_entry.state = TAG_RESIDENT;
        decision.modify_entry.dirty = unc;
        decision.modify_entry.pin   = MM_PIN_W'(1);
      end
      default: begin
        decision.modify             = 1'b1;
        decision.modify_way         = op_way;
        decision.modify_entry       = current;
        decision.modify_entry.state = TAG_RESIDENT;
        decision.unpark             = current.pin == '0;
      end
    endcase

    // Start a write-back when the set holds too many dirty ways and this op leaves the row alone,
    // or when a flush visits the set
    if (((threshold_allowed && over_threshold && wb_allowed) || kind == XLT_SWEEP) && wb_any &&
        wb_credit_ok) begin
      decision.wb_start           = 1'b1;
      decision.modify             = 1'b1;
      decision.modify_way         = wb_way;
      decision.modify_entry       = row[wb_way];
      decision.modify_entry.state = TAG_WRITING;
      decision.modify_entry.dirty = 1'b0;
    end
  end

endmodule
