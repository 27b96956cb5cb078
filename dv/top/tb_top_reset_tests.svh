// PORTS IN RESET
// No ready of a port the block accepts on while rst_n is low, and no command accepted before
// CTRL.enable has been written since the reset
longint unsigned reset_edges;
longint unsigned edges_since_release;
bit enable_written;
bit first_cycle_command;
bit first_cycle_apb;
longint unsigned commands_waiting_cycles;

function automatic void check_ports_quiet(string when);
  if (s_cmd_tready || s_fs_tready || m_axi_rready || m_axi_bready || s_apb_pready) begin
    fail($sformatf("a ready is high %s: command %0d flash status %0d AXI R %0d AXI B %0d APB %0d",
                   when, s_cmd_tready, s_fs_tready, m_axi_rready, m_axi_bready, s_apb_pready));
  end
  if (m_cpl_tvalid || m_fw_tvalid || m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || irq) begin
    fail($sformatf("a valid or irq is high %s: completion %0d flash work %0d AR %0d AW %0d W %0d irq %0d",
                   when, m_cpl_tvalid, m_fw_tvalid, m_axi_arvalid, m_axi_awvalid, m_axi_wvalid,
                   irq));
  end
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    reset_edges++;
    edges_since_release = 0;
    enable_written = 0;
    check_ports_quiet("in reset");
  end else begin
    if (edges_since_release == 0 && reset_edges != 0) check_ports_quiet("at the first edge after reset");
    if (edges_since_release == 1) begin
      first_cycle_command = s_cmd_tvalid;
      first_cycle_apb = s_apb_psel;
    end
    edges_since_release++;
    if (!enable_written && s_cmd_tvalid) commands_waiting_cycles++;
    if (!enable_written && s_cmd_tready) fail("command port ready before CTRL.enable was written");
    if (s_apb_psel && s_apb_penable && s_apb_pready && s_apb_pwrite && s_apb_paddr == REG_CTRL &&
        s_apb_pwdata[0])
      enable_written = 1;
  end
end

// RESET AND FIRST ACCESS
// rst_n falls between two edges and rises on a falling edge. A command and an ID read are put on
// their ports at the first rising edge after that, so the block sees both from the first cycle
// out of reset.
task automatic reset_under_traffic(input int unsigned cycles);
  logic [31:0] value;
  // The generator keeps running, so a submit that waits for a tag or ring room in reset gives up
  // as after a power cut
  u_front.power_off = 1;
  #3 rst_n = 1'b0;
  model_reset();
  jw_on = 0;
  jw_entries_on = 0;
  u_flash.rebuild_reads = 0;
  fill_base  = 0;
  fill_limit = 0;
  repeat (cycles) @(posedge clk);
  u_front.power_off = 0;
  @(negedge clk) rst_n = 1'b1;
  clear_port_counts();
  u_front.submit(OP_READ, 5, 1);
  apb_requests.push_back('{write: 1'b0, address: REG_ID, data: '0});
  apb_posted++;
  while (apb_served != apb_posted) @(posedge clk);
  value = apb_rdata;
  if (value != BLOCK_ID) fail($sformatf("ID reads %08h in the first access after reset", value));
  if (!first_cycle_command || !first_cycle_apb) begin
    fail($sformatf("first cycle after reset: command valid %0d, APB select %0d",
                   first_cycle_command, first_cycle_apb));
  end
  check_reset_values();
endtask

typedef struct {
  logic [11:0] offset;
  logic [31:0] value;
} reset_value_t;

// Every register at its reset value, before the start-up writes any
task automatic check_reset_values();
  reset_value_t table_values[$];
  logic [31:0] value;
  table_values = '{
      '{12'h004, 32'h0}, '{12'h00C, 32'h0}, '{12'h010, 32'h0}, '{12'h014, 32'h0},
      '{12'h020, 32'h0}, '{12'h024, 32'h0}, '{12'h028, 32'h0},
      '{12'h02C, 32'h0}, '{12'h030, 32'h0}, '{12'h034, 32'h0}, '{12'h038, 32'h0},
      '{12'h03C, 32'h0}, '{12'h040, 32'h0}, '{12'h044, 32'h0}, '{12'h048, 32'h0},
      '{12'h04C, 32'h0}, '{12'h050, 32'h0}, '{12'h054, 32'h0}, '{12'h058, 32'h0},
      '{12'h05C, 32'd32}, '{12'h060, 32'd4096}, '{12'h064, 32'd8}, '{12'h068, 32'd8},
      '{12'h06C, 32'd6}, '{12'h070, 32'd2}, '{12'h074, 32'd64}, '{12'h078, 32'h1F10},
      '{12'h080, 32'h0}, '{12'h084, 32'h0}, '{12'h088, 32'h1FFF}, '{12'h08C, 32'h0},
      '{12'h090, 32'h20_0000}, '{12'h094, 32'd65024}, '{12'h098, 32'd16}, '{12'h09C, 32'h0},
      '{12'h0A0, 32'h0}, '{12'h0A4, 32'h0}, '{12'h0A8, 32'h0}, '{12'h0F0, 32'h0}
  };
  foreach (table_values[i]) begin
    apb_read(table_values[i].offset, value);
    if (value != table_values[i].value) begin
      fail($sformatf("register %03h reads %08h after reset, its reset value is %08h",
                     table_values[i].offset, value, table_values[i].value));
    end
  end
  apb_read(REG_STATUS, value);
  if (value[5:1] != 0) fail($sformatf("STATUS reads %08h after reset", value));

  // FREE_COUNT follows the pool sweep, which links every superblock and takes both reserves
  // before init done
  apb_read(REG_FREE_COUNT, value);
  if (value > SUPERBLOCKS) fail($sformatf("FREE_COUNT reads %0d during the pool sweep", value));
  list_statistics();
  foreach (statistics[i]) begin
    apb_read(statistics[i].offset, value);
    if (statistics[i].offset == 12'h194 ? value != SPARE_NUMBERS : value != 0) begin
      fail($sformatf("%s reads %0d after reset", statistics[i].name, value));
    end
    apb_read(statistics[i].offset + SNAP_OFFSET, value);
    if (value != 0) fail($sformatf("SNAP of %s reads %0d after reset", statistics[i].name, value));
  end
  poll_status(0, 2000000);
  apb_read(REG_FREE_COUNT, value);
  if (value != SUPERBLOCKS - 2 - REBUILD_FLOOR) begin
    fail($sformatf("FREE_COUNT reads %0d at init done, where the pool holds %0d above the floor",
                   value, SUPERBLOCKS - 2 - REBUILD_FLOOR));
  end
endtask

// AFTER THE RESET
// A format and the start-up, the commands that waited on the port, a short run, the audit, and
// every statistic since the reset against the bench counts
task automatic run_after_reset(input longint unsigned commands);
  bench_counts_t at_reset;
  bench_counts_t counts;
  longint unsigned accepted_before;
  at_reset = bench_counts();
  accepted_before = u_front.accepted_count;
  start_up();
  while (traffic_running && u_front.accepted_count < accepted_before + commands) @(posedge clk);
  traffic_stop = 1;
  while (traffic_running) @(posedge clk);
  settle();
  journal_quiet();
  counts = counts_since(bench_counts(), at_reset);
  counts.checkpoints = jw_acked_checkpoints;
  counts.journal_records = jw_acked_records;
  counts.retired = u_flash.retired_sb.num();
  counts.remaps = owed_spares();
  take_snapshot(SNAPSHOT_COPY);
  check_statistics("since the reset", counts, 1);
  $display("COVER %0d cycles with a command waiting before CTRL.enable, %0d reset edges",
           commands_waiting_cycles, reset_edges);
  if (commands_waiting_cycles == 0) fail("no command waited on the port after the reset");
  audit(0);
endtask

task automatic reset_settings();
  gc_settings(RAISED_LOW, CRITICAL_MIN);
  ckpt_closes_setting = 2;
  journal_size_setting = JOURNAL_BYTES;
  flash_fast = 1;
  journal_start();
  list_statistics();
  clear_port_counts();
endtask

// TESTS
// Reset while GC relocates a victim
task automatic test_reset_during_gc();
  longint unsigned reads_before;
  longint unsigned start;
  reset_settings();
  start_up();
  fill_sequential(0, DATA_SLOTS * 12, 16);
  fork
    churn(1000000, DATA_SLOTS * 12, 48);
  join_none
  reads_before = u_flash.gc_reads;
  start = cycle;
  while (u_flash.gc_reads < reads_before + 20 + $urandom % 200 && cycle - start < 3000000) begin
    @(posedge clk);
  end
  if (u_flash.gc_reads < reads_before + 20) begin
    fail("GC never read a victim, so the reset is not during GC");
    return;
  end
  $display("COVER reset during GC at cycle %0d, %0d GC reads and %0d erases so far", cycle,
           u_flash.gc_reads, u_flash.erases);
  reset_under_traffic(20 + $urandom % 40);
  run_after_reset(800);
endtask

// Reset while a checkpoint writes its image
task automatic test_reset_during_checkpoint();
  longint unsigned images_before;
  longint unsigned start;
  reset_settings();
  start_up();
  fork
    churn(1000000, DATA_SLOTS * 8, 48);
  join_none
  images_before = u_flash.image_arrivals.size();
  start = cycle;
  while (!(jw_running && u_flash.image_arrivals.size() > images_before) &&
         cycle - start < 3000000)
    @(posedge clk);
  if (!jw_running) begin
    fail("no checkpoint wrote an image, so the reset is not during a checkpoint");
    return;
  end
  // An image program takes 40 cycles in the fast flash, so the root cannot come first
  repeat ($urandom % 16) @(posedge clk);
  $display("COVER reset during checkpoint %0d at cycle %0d, %0d image programs", jw_ckpts.size(),
           cycle, u_flash.image_arrivals.size());
  if (!jw_running) fail("the checkpoint ended before the reset, so the case is not covered");
  reset_under_traffic(20 + $urandom % 40);
  run_after_reset(800);
endtask

// Reset while a rebuild runs. A first reset keeps the flash and DRAM, and the rebuild that follows
// it is cut short by a second reset, after which the drive is formatted on a new flash.
task automatic test_reset_during_rebuild();
  logic [31:0] status;
  longint unsigned start;
  reset_settings();
  start_up();
  fork
    churn(1000000, DATA_SLOTS * 8, 48);
  join_none
  repeat (60000) @(posedge clk);

  // FIRST RESET AND THE REBUILD
  u_flash.keep_contents = 1;
  reset_under_traffic(20 + $urandom % 40);
  apb_write_base(REG_CACHE_BASE, CACHE_BASE);
  apb_write_base(REG_DIR_BASE, DIR_BASE);
  apb_write_base(REG_BLK_BASE, BLK_BASE);
  apb_write_base(REG_SUMMARY_BASE, SUMMARY_BASE);
  apb_write_base(REG_GC_BASE, GC_BASE);
  apb_write_base(REG_JOURNAL_BASE, JOURNAL_BASE);
  apb_write_base(REG_WB_BASE, WB_BASE);
  apb_write_base(REG_REBUILD_BASE, REBUILD_BASE);
  apb_write(REG_WB_SLOTS, wb_slots_setting);
  apb_write(REG_FREE_LOW, free_low_setting);
  apb_write(REG_FREE_CRITICAL, free_critical_setting);
  apb_write(REG_JOURNAL_SIZE, journal_size_setting);
  apb_write(REG_CKPT_CLOSES, ckpt_closes_setting);
  poll_status(0, 2000000);
  u_flash.rebuild_reads = 1;
  apb_write(REG_REBUILD, 32'h1);
  start = cycle;
  do apb_read(REG_STATUS, status); while (!status[4] && !status[5] && cycle - start < 100000);
  if (!status[4]) begin
    fail($sformatf("STATUS reads %08h after REBUILD.start, so the reset is not during a rebuild",
                   status));
    return;
  end
  repeat ($urandom % 3000) @(posedge clk);
  apb_read(REG_STATUS, status);
  $display("COVER reset during a rebuild %0d cycles after its start, STATUS %08h", cycle - start,
           status);
  if (!status[4]) fail("the rebuild ended before the reset, so the case is not covered");

  // SECOND RESET
  u_flash.keep_contents = 0;
  reset_under_traffic(20 + $urandom % 40);
  run_after_reset(800);
endtask
