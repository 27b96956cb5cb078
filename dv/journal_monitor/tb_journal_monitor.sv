// Hand-made journal streams through the monitor of the top-level bench.
module tb_journal_monitor;
  import mm_pkg::*;
  import tb_top_pkg::*;
  import tb_top_journal_pkg::*;

  localparam longint unsigned JOURNAL = 64'h1000_0000;
  localparam longint unsigned DIRECTORY = 64'h2000_0000;
  localparam longint unsigned BLOCKS = 64'h3000_0000;
  localparam int unsigned MAP_PAGES = 8;
  localparam int unsigned SUPERBLOCKS = 32;
  localparam int unsigned DIES = 4;
  localparam int unsigned PLANES = 1;
  localparam int unsigned BLOCK_COUNT = SUPERBLOCKS * DIES * PLANES;

  localparam logic [3:0] TRIM = 4'd1;
  localparam logic [3:0] OPEN = 4'd3;
  localparam logic [3:0] CLOSE = 4'd4;
  localparam logic [3:0] ERASE = 4'd5;
  localparam logic [3:0] REMAP = 4'd7;
  localparam logic [3:0] DIR_DELTA = 4'd8;
  localparam logic [3:0] BLK_DELTA = 4'd9;
  localparam logic [3:0] START = 4'd10;
  localparam logic [3:0] ROOT = 4'd11;

  int unsigned cases;
  int unsigned wrong;
  longint unsigned written;  // records written in the current stream

  // CRC-8 of bits 127:8, byte by byte with a table built here, to stay apart from the monitor's
  logic [7:0] crc_table[256];

  function automatic void build_crc_table();
    logic [7:0] value;
    for (int b = 0; b < 256; b++) begin
      value = 8'(b);
      for (int k = 0; k < 8; k++) value = value[7] ? {value[6:0], 1'b0} ^ 8'h07 : {value[6:0], 1'b0};
      crc_table[b] = value;
    end
  endfunction

  function automatic logic [7:0] crc(logic [119:0] bits);
    logic [7:0] value;
    value = 8'hFF;
    for (int b = 14; b >= 0; b--) value = crc_table[value ^ bits[b*8+:8]];
    return value;
  endfunction

  function automatic logic [127:0] record(logic [3:0] kind, logic [95:0] payload);
    logic [127:0] bits;
    bits = {kind, 20'(written), payload, 8'h00};
    bits[7:0] = crc(bits[127:8]);
    return bits;
  endfunction

  // STREAM
  task automatic tick(input int unsigned cycles = 1);
    repeat (cycles) cycle++;
  endtask

  function automatic void put_slot(longint unsigned slot, logic [127:0] bits, output longint unsigned numbers[$]);
    line_t line;
    logic [MM_DRAM_STRB_W-1:0] strb;
    longint unsigned address;
    address = JOURNAL + slot * 16;
    line = dram_read(address >> 5);
    strb = '0;
    if (slot % 2 == 0) begin
      line[127:0] = bits;
      strb[15:0] = '1;
    end else begin
      line[255:128] = bits;
      strb[31:16] = '1;
    end
    dram_write(address >> 5, line, strb);
    jw_beat(address >> 5, dram_read(address >> 5), strb, numbers);
  endfunction

  // Writes a record, then acknowledges it a few cycles later
  task automatic send(input logic [3:0] kind, input logic [95:0] payload, input bit ack = 1);
    longint unsigned numbers[$];
    put_slot(written % jw_slots, record(kind, payload), numbers);
    written++;
    tick(2);
    if (ack) jw_ack(numbers, cycle);
    tick(2);
  endtask

  task automatic set_entry(input longint unsigned block, input logic [63:0] value);
    line_t line;
    logic [MM_DRAM_STRB_W-1:0] strb;
    longint unsigned address;
    address = BLOCKS + block * 8;
    line = dram_read(address >> 5);
    line[(address%32)*8+:64] = value;
    strb = '0;
    strb[address%32+:8] = '1;
    dram_write(address >> 5, line, strb);
    begin
      longint unsigned numbers[$];
      jw_beat(address >> 5, dram_read(address >> 5), strb, numbers);
    end
    tick(2);
  endtask

  function automatic logic [63:0] fresh_entry(int unsigned sb);
    return {11'd0, 16'd0, 3'd0, 8'd0, 13'h1FFF, 13'(sb)};
  endfunction

  // A formatted journal of the smallest size for one cache way, no trigger but closes
  task automatic begin_stream(input longint unsigned closes = 16'hFFFF);
    longint unsigned numbers[$];
    jw_count_only = 1;
    jw_failures = 0;
    written = 0;
    jw_cache_limit = 32'h0001;
    jw_cache_slots = 1024;
    jw_dies = DIES;
    jw_planes = PLANES;
    jw_begin(JOURNAL, 32, 32'hF_FFFF, closes, SUPERBLOCKS);
    for (longint unsigned slot = 0; slot < jw_slots; slot++) put_slot(slot, '0, numbers);
    for (int unsigned m = 0; m < MAP_PAGES; m++) begin
      dram_write((DIRECTORY + m * 4) >> 5, '1, 32'hF << ((DIRECTORY + m * 4) % 32));
    end
    for (int unsigned b = 0; b < BLOCK_COUNT; b++) begin
      line_t line;
      line = dram_read((BLOCKS + b * 8) >> 5);
      line[((BLOCKS + b * 8) % 32)*8+:64] = fresh_entry(b / DIES);
      dram_write((BLOCKS + b * 8) >> 5, line, '1);
    end
    jw_begin_entries(DIRECTORY, MAP_PAGES, BLOCKS, BLOCK_COUNT);
    tick(10);
  endtask

  task automatic expect_failures(input string name, input bit bad);
    cases++;
    $display("CASE %0s: %0d monitor failures, %0s expected", name, jw_failures, bad ? "some" : "none");
    if (bad ? jw_failures == 0 : jw_failures != 0) begin
      wrong++;
      fail($sformatf("case %0s: %0d monitor failures", name, jw_failures));
    end
  endtask

  // PAYLOADS (interface.rst)
  function automatic logic [95:0] sb_payload(int unsigned sb, int unsigned stream = 0,
                                             int unsigned erase_count = 0, bit checkpoint = 0);
    return 96'({16'(erase_count), checkpoint, 1'b0, 2'(stream), 12'(sb)});
  endfunction

  function automatic logic [95:0] start_payload(logic [2:0] cause, int unsigned number,
                                                longint unsigned version);
    return 96'({48'(version), cause, 32'(number)});
  endfunction

  function automatic logic [95:0] root_payload(longint unsigned start, int unsigned part, bit last,
                                               int unsigned count, logic [59:0] body);
    return 96'({20'(start), 3'(part), last, 4'(count), body});
  endfunction

  function automatic logic [95:0] remap_payload(int unsigned sb, int unsigned die,
                                                logic [36:0] bits);
    return 96'({12'(sb), 8'(die), 2'd0, bits});
  endfunction

  // CASES
  task automatic good_stream();
    logic [36:0] remapped;
    logic [63:0] entry;
    begin_stream(1);
    send(OPEN, sb_payload(1));
    send(TRIM, 96'({31'd5, 48'd10}));
    send(DIR_DELTA, 96'({19'd2, 31'h100}));
    send(CLOSE, sb_payload(1));
    send(START, start_payload(3'b100, 0, 11));
    send(OPEN, sb_payload(2, 1));
    send(ERASE, sb_payload(3, 0, 1));
    entry = fresh_entry(3);
    entry[52:37] = 1;
    set_entry(3 * DIES, entry);
    remapped = {3'd1, 8'd5, 13'd16, 13'd3};
    send(REMAP, remap_payload(3, 1, remapped));
    entry[36:0] = remapped;
    set_entry(3 * DIES + 1, entry);
    send(ROOT, root_payload(4, 0, 0, 0, 60'(31'h7FFF_FFFF)));
    send(ROOT, root_payload(4, 1, 1, 1, 60'(2)));
    expect_failures("good stream", 0);
    if (jw_acked_checkpoints != 1 || jw_tail != 4 || jw_dir_changes.size() != 0) begin
      wrong++;
      fail($sformatf("good stream: %0d checkpoints, tail %0d", jw_acked_checkpoints, jw_tail));
    end
  endtask

  task automatic bad_streams();
    logic [63:0] entry;
    begin_stream();
    entry = fresh_entry(3);
    entry[52:37] = 1;
    set_entry(3 * DIES, entry);
    expect_failures("erase count changed with no record", 1);

    begin_stream();
    entry = fresh_entry(3);
    entry[52:37] = 1;
    send(ERASE, sb_payload(3, 0, 1), 0);
    set_entry(3 * DIES, entry);
    expect_failures("erase count changed before the record was acknowledged", 1);

    begin_stream();
    send(REMAP, remap_payload(3, 1, {3'd1, 8'd5, 13'd16, 13'd3}));
    entry = fresh_entry(3);
    entry[36:0] = {3'd1, 8'd5, 13'd17, 13'd3};
    set_entry(3 * DIES + 1, entry);
    expect_failures("remap written with another spare than its record", 1);

    begin_stream();
    send(ERASE, sb_payload(3, 0, 2));
    expect_failures("first erase record with count 2", 1);

    begin_stream();
    send(ERASE, sb_payload(3, 1, 1));
    expect_failures("erase record with a stream", 1);

    begin_stream();
    send(START, start_payload(3'b010, 0, 1));
    expect_failures("start naming JOURNAL_HIGH below it", 1);

    begin_stream();
    send(START, start_payload(3'b001, 0, 1));
    expect_failures("start naming the reserve below it", 1);

    begin_stream(1);
    send(TRIM, 96'({31'd5, 48'd10}));
    send(CLOSE, sb_payload(1));
    send(START, start_payload(3'b100, 0, 10));
    expect_failures("start version not above a trim", 1);

    begin_stream(1);
    send(CLOSE, sb_payload(1));
    send(START, start_payload(3'b100, 1, 1));
    expect_failures("first checkpoint numbered 1", 1);

    begin_stream(1);
    send(CLOSE, sb_payload(1));
    send(START, start_payload(3'b100, 0, 1));
    send(ROOT, root_payload(1, 0, 1, 1, 60'(31'h7FFF_FFFF)));
    expect_failures("root part 0 with a count", 1);

    begin_stream(1);
    send(OPEN, sb_payload(1));
    send(CLOSE, sb_payload(1));
    send(START, start_payload(3'b100, 0, 1));
    for (int unsigned sb = 0; sb < 17; sb++) send(OPEN, sb_payload(sb));
    expect_failures("17 opens in one checkpoint", 1);

    begin_stream(1);
    send(CLOSE, sb_payload(1));
    for (int unsigned i = 0; i < 52; i++) send(TRIM, 96'({31'(i), 48'(i + 1)}));
    expect_failures("no start 52 records after the closes trigger", 1);

    begin_stream();
    for (int unsigned i = 0; i <= jw_slots - jw_reserve; i++) send(TRIM, 96'({31'(i), 48'(i + 1)}));
    expect_failures("trim written past N - R", 1);

    begin_stream();
    for (int unsigned i = 0; i < jw_slots - jw_reserve; i++) send(TRIM, 96'({31'(i), 48'(i + 1)}));
    expect_failures("trims up to N - R", 0);

    begin_stream();
    send(BLK_DELTA, '0);
    expect_failures("a JR_BLK_DELTA record", 1);

    begin_stream();
    begin
      longint unsigned numbers[$];
      logic [127:0] bits;
      bits = record(OPEN, sb_payload(1));
      bits[0] = !bits[0];
      put_slot(0, bits, numbers);
      written++;
    end
    expect_failures("a record with a wrong check", 1);
  endtask

  // REGISTER RULES against the figures of the interface
  task automatic register_rules();
    cases++;
    if (jw_reserve_of(32'h1F10, 65536) != 66048 ||
        jw_size_in_use(32'h1_0000, 32'h1F10, 65536) != 1060864 ||
        jw_size_in_use(32'h20_0000, 32'h1F10, 65536) != 32'h20_0000 ||
        jw_high_in_use(65024, 32'h20_0000, 32'h1F10, 65536) != 65024 ||
        jw_high_in_use(32'hF_FFFF, 32'h20_0000, 32'h1F10, 65536) != 65024 ||
        jw_size_in_use(2048, 32'h1F10, 1024) != 28672 ||
        jw_closes_in_use(0) != 1 || jw_closes_in_use(16) != 16) begin
      wrong++;
      fail("the register rules of the monitor disagree with the figures of the interface");
    end
  endtask

  initial begin
    build_crc_table();
    good_stream();
    bad_streams();
    register_rules();
    jw_count_only = 0;
    $display("COVER %0d monitor cases", cases);
    if (wrong == 0 && error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d cases wrong)", wrong);
    $finish;
  end

endmodule
