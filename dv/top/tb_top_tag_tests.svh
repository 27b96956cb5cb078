// COMMAND DONES WITH ST_TAG_BUSY
longint unsigned tag_busy_dones;

always @(posedge clk) begin
  cpl_desc_t done;
  done = cpl_desc_t'(m_cpl_tdata);
  if (!rst_n) begin
    tag_busy_dones = 0;
  end else if (m_cpl_tvalid && m_cpl_tready && done.kind == CPL_CMD_DONE &&
               done.status == ST_TAG_BUSY) begin
    tag_busy_dones++;
  end
end

// REFUSED COMMAND HOLDS ITS TAG
// A command with a bad opcode waits at the held completion port while a one-page read, a one-page
// trim and a flush of its tag are accepted. The three must complete with ST_TAG_BUSY, and the
// pages they name must keep their written data.
task automatic test_tag_refused_held();
  localparam int unsigned TAG = 300;
  localparam longint unsigned READ_LPN = 4000;
  localparam longint unsigned TRIM_LPN = 4100;
  longint unsigned accepted;
  longint unsigned busy_before;

  start_up();
  write(READ_LPN, 1);
  write(TRIM_LPN, 1);
  settle();

  // Refused command at the held port
  cpl_stall_percent = 100;
  busy_before = tag_busy_dones;
  accepted = u_front.accepted_count;
  command(4'd9, 10, 1, 0, TAG);
  while (u_front.accepted_count == accepted) @(posedge clk);
  repeat (5) @(posedge clk);

  // Same tag while the refused command is in flight
  command(OP_READ, READ_LPN, 1, 0, TAG);
  command(OP_TRIM, TRIM_LPN, 1, 0, TAG);
  command(OP_FLUSH, 0, 0, 0, TAG);
  while (u_front.accepted_count - accepted < 4) @(posedge clk);
  repeat (200) @(posedge clk);
  if (u_front.completed_count != u_front.accepted_count - 4) begin
    fail("a completion was accepted while the port was held");
  end
  cpl_stall_percent = 10;
  settle();
  if (tag_busy_dones - busy_before != 3) begin
    fail($sformatf(
         "%0d commands completed with ST_TAG_BUSY, expected 3", tag_busy_dones - busy_before));
  end

  // Pages of the refused trim and read
  read(READ_LPN, 1);
  read(TRIM_LPN, 1);
  settle();
  audit(0);
endtask
