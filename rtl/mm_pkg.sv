// Shared types, widths and geometry helpers of the flash translation layer.
package mm_pkg;

  // DEFAULT GEOMETRY
  localparam int unsigned MM_CHANNELS = 16;
  localparam int unsigned MM_WAYS = 8;
  localparam int unsigned MM_PLANES = 4;
  localparam int unsigned MM_PAGES_PER_BLOCK = 256;
  localparam int unsigned MM_SUPERBLOCKS = 4096;
  localparam int unsigned MM_CACHE_SLOTS = 65536;
  localparam int unsigned MM_LOGICAL_PAGES = 1875000000;
  localparam int unsigned MM_SLOTS_PER_PAGE = 4;
  localparam int unsigned MM_CACHE_WAYS = 16;
  localparam int unsigned MM_ENTRIES_PER_MAP_PAGE = 4096;
  localparam int unsigned MM_MISSES = 256;
  localparam int unsigned MM_COMMANDS = 1024;
  localparam int unsigned MM_PROGRAMS = 256;  // program units tracked by mm_alloc
  localparam int unsigned MM_BAD_TABLE_COUNT_W = 24;  // entries of the factory bad-block table

  // FIELD WIDTHS (sized for the largest legal geometry)
  localparam int unsigned MM_LPN_W = 31;
  localparam int unsigned MM_PPA_W = 31;
  localparam int unsigned MM_ENTRY_W = 32;
  localparam int unsigned MM_VERSION_W = 48;
  localparam int unsigned MM_MPN_W = 19;
  localparam int unsigned MM_MAP_INDEX_W = 12;  // entry within a map page
  localparam int unsigned MM_WB_SLOT_W = 31;
  localparam int unsigned MM_CMD_TAG_W = 10;
  localparam int unsigned MM_PAGE_COUNT_W = 16;
  localparam int unsigned MM_SLOT_W = 2;
  localparam int unsigned MM_PLANE_W = 2;
  localparam int unsigned MM_DIE_W = 8;
  localparam int unsigned MM_CHANNEL_W = 5;
  localparam int unsigned MM_PAGE_W = 8;
  localparam int unsigned MM_SB_W = 12;
  localparam int unsigned MM_PBLOCK_W = 13;
  localparam int unsigned MM_CSLOT_W = 16;  // map-cache slot, {set, way}
  localparam int unsigned MM_CWAY_W = 4;
  localparam int unsigned MM_MISS_W = 8;
  localparam int unsigned MM_OPID_W = 12;
  localparam int unsigned MM_PROG_W = 8;
  localparam int unsigned MM_BEAT_W = 4;  // slot beat within a program
  localparam int unsigned MM_EPOCH_W = 2;
  localparam int unsigned MM_CTX_W = 16;
  localparam int unsigned MM_FENCE_W = 8;  // outstanding-lookup ring sequence
  localparam int unsigned MM_SBCOUNT_W = 20;  // valid slots of a superblock
  localparam int unsigned MM_ERASE_W = 16;

  // DRAM PORT
  localparam int unsigned MM_DRAM_ADDR_W = 40;
  localparam int unsigned MM_DRAM_DATA_W = 256;
  localparam int unsigned MM_DRAM_STRB_W = MM_DRAM_DATA_W / 8;
  localparam int unsigned MM_DRAM_LID_W = 7;  // id inside one client
  localparam int unsigned MM_DRAM_CLIENT_W = 3;
  localparam int unsigned MM_DRAM_ID_W = MM_DRAM_CLIENT_W + MM_DRAM_LID_W;
  localparam int unsigned MM_DRAM_READS = 128;
  localparam int unsigned MM_FRAME_W = MM_DRAM_ADDR_W - 12;  // 4 KiB frame number

  // DRAM CLIENTS AND THEIR READ BUDGETS
  localparam int unsigned MM_CLIENT_XLT = 0;
  localparam int unsigned MM_CLIENT_MSHR = 1;
  localparam int unsigned MM_CLIENT_GTD = 2;
  localparam int unsigned MM_CLIENT_BLK = 3;
  localparam int unsigned MM_CLIENT_ALLOC = 4;
  localparam int unsigned MM_CLIENT_GC = 5;
  localparam int unsigned MM_CLIENT_CKPT = 6;
  localparam int unsigned MM_DRAM_CLIENTS = 7;
  localparam int unsigned MM_READS_XLT = 96;
  localparam int unsigned MM_READS_MSHR = 8;
  localparam int unsigned MM_READS_GTD = 8;
  localparam int unsigned MM_READS_BLK = 8;
  localparam int unsigned MM_READS_ALLOC = 0;
  localparam int unsigned MM_READS_GC = 8;
  localparam int unsigned MM_READS_CKPT = 16;  // used only by the rebuild, which runs alone

  // REQUESTER CREDITS TOWARD mm_xlt
  localparam int unsigned MM_XLT_CREDITS_CMD = 384;
  localparam int unsigned MM_XLT_CREDITS_ALLOC = 64;
  localparam int unsigned MM_XLT_CREDITS_GC = 64;
  localparam int unsigned MM_XLT_CREDITS_CKPT = 16;
  localparam int unsigned MM_XLT_CREDITS = MM_XLT_CREDITS_CMD + MM_XLT_CREDITS_ALLOC +
      MM_XLT_CREDITS_GC + MM_XLT_CREDITS_CKPT;

  // OTHER CREDITS
  localparam int unsigned MM_ALLOC_CREDITS = 32;  // host pages mm_cmd may hand to mm_alloc
  localparam int unsigned MM_DELTA_MARGIN = 16;  // free delta FIFO entries when not almost full
  localparam int unsigned MM_RING_EPOCHS = 4;  // write-buffer ring epochs of the oldest-slot pad
  localparam int unsigned MM_RING_EPOCH_W = 2;

  // GARBAGE COLLECTION
  localparam int unsigned MM_GC_FRAMES = 64;  // 4 KiB relocation frames of the GC buffer
  localparam int unsigned MM_GC_BUCKETS = 256;  // valid-count buckets of closed superblocks
  localparam int unsigned MM_EPOCHS = 4;  // location epochs of the erase fence

  // BASIC TYPES
  typedef logic [MM_LPN_W-1:0] lpn_t;
  typedef logic [MM_PPA_W-1:0] ppa_t;
  typedef logic [MM_VERSION_W-1:0] version_t;
  typedef logic [MM_MPN_W-1:0] mpn_t;
  typedef logic [MM_WB_SLOT_W-1:0] wb_slot_t;
  typedef logic [MM_CMD_TAG_W-1:0] cmd_tag_t;
  typedef logic [MM_FRAME_W-1:0] frame_t;
  typedef logic [MM_DIE_W-1:0] die_t;
  typedef logic [MM_SB_W-1:0] sb_t;
  typedef logic [MM_PAGE_W-1:0] page_t;
  typedef logic [MM_PBLOCK_W-1:0] pblock_t;
  typedef logic [MM_CSLOT_W-1:0] cslot_t;
  typedef logic [MM_MISS_W-1:0] miss_id_t;
  typedef logic [MM_OPID_W-1:0] op_id_t;
  typedef logic [MM_PROG_W-1:0] prog_id_t;
  typedef logic [MM_EPOCH_W-1:0] epoch_t;
  typedef logic [MM_RING_EPOCH_W-1:0] ring_epoch_t;
  typedef logic [MM_CTX_W-1:0] ctx_t;
  typedef logic [MM_FENCE_W-1:0] fence_t;
  typedef logic [MM_BAD_TABLE_COUNT_W-1:0] bad_count_t;
  typedef logic [MM_DRAM_ADDR_W-1:0] dram_addr_t;

  // MAP ENTRY
  // With wb set, value holds a write-buffer slot; otherwise it holds a PPA.
  typedef struct packed {
    logic wb;
    logic [MM_PPA_W-1:0] value;
  } entry_t;

  localparam ppa_t MM_PPA_UNMAPPED = 31'h7FFF_FFFF;
  localparam ppa_t MM_PPA_UNC = 31'h7FFF_FFFE;
  localparam entry_t MM_ENTRY_UNMAPPED = '{wb: 1'b0, value: MM_PPA_UNMAPPED};
  localparam entry_t MM_ENTRY_UNC = '{wb: 1'b0, value: MM_PPA_UNC};

  function automatic logic mm_entry_is_ppa(entry_t entry);
    return !entry.wb && (entry.value != MM_PPA_UNMAPPED) && (entry.value != MM_PPA_UNC);
  endfunction

  // STREAMS
  typedef enum logic [1:0] {
    STREAM_HOT  = 2'd0,
    STREAM_COLD = 2'd1,
    STREAM_GC   = 2'd2,
    STREAM_MAP  = 2'd3
  } stream_e;

  // SPARE-AREA TOKEN
  typedef enum logic [1:0] {
    TOKEN_DATA    = 2'd0,
    TOKEN_MAP     = 2'd1,
    TOKEN_SUMMARY = 2'd2,
    TOKEN_PAD     = 2'd3
  } token_kind_e;

  // id holds the LPN for data and the map page number for a map page.
  typedef struct packed {
    token_kind_e kind;
    logic [MM_LPN_W-1:0] id;
    version_t version;
  } token_t;

  // HOST COMMAND DESCRIPTOR (command port, 128 bits)
  typedef enum logic [3:0] {
    OP_READ  = 4'd0,
    OP_WRITE = 4'd1,
    OP_TRIM  = 4'd2,
    OP_FLUSH = 4'd3
  } opcode_e;

  // buffer is the read buffer's 4 KiB frame for a read, and the first write-buffer slot for a write.
  typedef struct packed {
    logic [24:0] reserved;
    logic hint_cold;
    logic [3:0] opcode;
    cmd_tag_t tag;
    logic [MM_PAGE_COUNT_W-1:0] count;
    logic [31:0] lpn;
    logic [39:0] buffer;
  } cmd_desc_t;

  // COMPLETION DESCRIPTOR (completion port, 128 bits)
  typedef enum logic [2:0] {
    CPL_CMD_DONE   = 3'd0,
    CPL_READ_WB    = 3'd1,
    CPL_READ_ZERO  = 3'd2,
    CPL_WB_RELEASE = 3'd3
  } cpl_kind_e;

  typedef enum logic [3:0] {
    ST_OK            = 4'd0,
    ST_UNCORRECTABLE = 4'd1,
    ST_RANGE         = 4'd2,
    ST_BAD_OPCODE    = 4'd3,
    ST_ZERO_COUNT    = 4'd4,
    ST_TAG_BUSY      = 4'd5
  } status_e;

  // action is the last page's zero or write-buffer action carried by a command completion.
  typedef enum logic [1:0] {
    ACT_NONE = 2'd0,
    ACT_ZERO = 2'd1,
    ACT_WB   = 2'd2
  } cpl_action_e;

  typedef struct packed {
    logic [61:0] reserved;
    cpl_kind_e kind;
    cmd_tag_t tag;
    status_e status;
    cpl_action_e action;
    logic [MM_PAGE_COUNT_W-1:0] page;
    wb_slot_t wb_slot;
  } cpl_desc_t;

  // FLASH WORK DESCRIPTOR (flash work port, 128-bit beats)
  typedef enum logic [1:0] {
    FW_READ    = 2'd0,
    FW_PROGRAM = 2'd1,
    FW_ERASE   = 2'd2
  } fw_op_e;

  // One beat for a read or an erase, a header plus one slot beat per programmed slot for a program.
  typedef struct packed {
    logic [8:0] reserved;
    fw_op_e op;
    op_id_t op_id;
    die_t die;
    page_t page;
    logic [MM_PLANE_W-1:0] plane;  // read: plane read
    logic [MM_SLOT_W-1:0] slot;  // read: first slot read
    logic whole_page;  // read: all four slots of the plane page
    logic [3:0] plane_mask;  // program and erase: planes taking part
    pblock_t [3:0] block;  // physical block of each plane; a read uses block[plane]
    frame_t dest;  // read: DRAM frame of the first 4 KiB
  } fw_hdr_t;

  typedef struct packed {
    logic [18:0] reserved;
    frame_t source;  // DRAM frame holding the slot's data
    token_t token;
  } fw_slot_t;

  // FLASH STATUS (flash status port, 128 bits)
  typedef enum logic [2:0] {
    FS_OK            = 3'd0,
    FS_PROGRAM_FAIL  = 3'd1,
    FS_ERASE_FAIL    = 3'd2,
    FS_UNCORRECTABLE = 3'd3,
    FS_ERASED        = 3'd4   // read of a page not programmed since its erase
  } fs_status_e;

  // Outside the rebuild an erased page is handled as an uncorrectable one
  function automatic logic mm_read_failed(fs_status_e status);
    return status == FS_UNCORRECTABLE || status == FS_ERASED;
  endfunction

  typedef struct packed {
    logic [27:0] reserved;
    op_id_t op_id;
    fs_status_e status;
    logic [3:0] fail_mask;
    token_t token;  // read: token of the first slot read
  } fs_desc_t;

  // DRAM CLIENT CHANNELS
  typedef struct packed {
    logic [MM_DRAM_LID_W-1:0] id;
    logic [MM_DRAM_ADDR_W-1:0] addr;
    logic [7:0] len;  // beats minus one, 32-byte beats, INCR
  } dram_a_t;

  typedef struct packed {
    logic [MM_DRAM_DATA_W-1:0] data;
    logic [MM_DRAM_STRB_W-1:0] strb;
    logic last;
  } dram_w_t;

  typedef struct packed {
    logic [MM_DRAM_LID_W-1:0] id;
    logic [MM_DRAM_DATA_W-1:0] data;
    logic [1:0] resp;
    logic last;
  } dram_r_t;

  typedef struct packed {
    logic [MM_DRAM_LID_W-1:0] id;
    logic [1:0] resp;
  } dram_b_t;

  // TRANSLATION REQUESTS
  typedef enum logic [1:0] {
    XOP_LOOKUP = 2'd0,
    XOP_WRITE  = 2'd1,  // entry := value, returns the old entry and a new version
    XOP_TRIM   = 2'd2,  // entry := unmapped, returns the old entry and a new version
    XOP_CAS    = 2'd3   // entry := value if entry == expected, returns the old entry
  } xlt_op_e;

  typedef enum logic [1:0] {
    REQ_CMD   = 2'd0,
    REQ_ALLOC = 2'd1,
    REQ_GC    = 2'd2,
    REQ_CKPT  = 2'd3
  } requester_e;

  typedef struct packed {
    xlt_op_e op;
    requester_e src;
    ctx_t ctx;  // returned unchanged
    lpn_t lpn;
    entry_t value;
    entry_t expected;
    logic uncounted;  // cas: the expected slot holds no valid count, so it takes no decrement
  } xlt_req_t;

  typedef struct packed {
    xlt_op_e op;
    requester_e src;
    ctx_t ctx;
    lpn_t lpn;
    entry_t entry;  // lookup: entry read; write, trim, cas: entry before the operation
    version_t version;  // write and trim: version stamped
    logic cas_ok;
    epoch_t epoch;  // lookup: location epoch of the read that may follow
    fence_t fence;  // ring sequence after which no lookup can still return the old entry
  } xlt_rsp_t;

  // Write-buffer slot release, gated by the release fence and the lookup records.
  typedef struct packed {
    wb_slot_t slot;
    fence_t   fence;
  } wb_release_t;

  // VALID-COUNT CHANGES
  // count is 1 for a data slot and 4 for a map page, which fills one plane page.
  typedef struct packed {
    logic dec_valid;
    ppa_t dec_ppa;
    logic inc_valid;
    ppa_t inc_ppa;
    logic [2:0] count;
  } blk_delta_t;

  // HOST PAGE TO THE ALLOCATOR
  typedef struct packed {
    lpn_t lpn;
    version_t version;
    wb_slot_t slot;
    stream_e stream;
    ring_epoch_t ring_epoch;
  } host_page_t;

  // Write command accepted by mm_cmd, counted in its ring epoch until its slots are released
  typedef struct packed {
    ring_epoch_t epoch;
    logic [MM_PAGE_COUNT_W-1:0] pages;
  } ring_accept_t;

  // FLASH READS
  typedef struct packed {
    ctx_t   ctx;
    ppa_t   ppa;
    frame_t dest;
    epoch_t epoch;
    logic   whole_page;  // map-page load: all four slots of the plane page
  } flash_read_t;

  typedef struct packed {
    ctx_t ctx;
    fs_status_e status;
    token_t token;
  } flash_read_done_t;

  // PROGRAMS
  typedef struct packed {
    prog_id_t prog;
    stream_e stream;
    sb_t sb;
    page_t page;
    die_t die;
    logic [3:0] plane_mask;
  } prog_req_t;

  typedef struct packed {
    prog_id_t prog;
    logic [MM_BEAT_W-1:0] beat;  // plane * 4 + slot
  } prog_beat_req_t;

  typedef struct packed {
    prog_id_t prog;
    logic [MM_BEAT_W-1:0] beat;
    fw_slot_t slot;
  } prog_beat_t;

  typedef struct packed {
    prog_id_t   prog;
    fs_status_e status;
    logic [3:0] fail_mask;
  } prog_done_t;

  // ERASES
  typedef struct packed {
    ctx_t ctx;
    sb_t sb;
    die_t die;
    logic [3:0] plane_mask;
  } erase_req_t;

  typedef struct packed {
    ctx_t ctx;
    fs_status_e status;
    logic [3:0] fail_mask;
  } erase_done_t;

  // PHYSICAL BLOCK LOOKUP
  typedef struct packed {
    op_id_t tag;
    sb_t sb;
    die_t die;
    page_t page;
    logic [3:0] planes;  // planes the operation addresses
    logic from_table;  // every plane from the block table in DRAM, bitmap or not
  } pblock_req_t;

  typedef struct packed {
    op_id_t tag;
    pblock_t [3:0] block;
  } pblock_rsp_t;

  // DIRECTORY
  typedef struct packed {
    miss_id_t miss;
    mpn_t mpn;
  } gtd_lookup_t;

  // ppa is the first slot of the plane page holding the map page, or unmapped if never written.
  typedef struct packed {
    miss_id_t miss;
    ppa_t ppa;
    epoch_t epoch;
  } gtd_loc_t;

  // WRITE-BACK
  // stamp is the version counter when the write-back starts, or the stamp of the loaded copy
  // while a rebuild runs
  typedef struct packed {
    mpn_t     mpn;
    cslot_t   cslot;
    version_t stamp;
  } map_wb_t;

  typedef struct packed {
    mpn_t   mpn;
    cslot_t cslot;
    ppa_t   ppa;    // first slot of the new plane page
  } map_wb_done_t;

  // SUPERBLOCK TAKE
  typedef struct packed {
    stream_e stream;
    sb_t sb;
  } sb_grant_t;

  // MAP-PAGE DIRECTORY UPDATE
  // A relocation swaps the entry only if it still holds expected, and answers mm_gc instead of mm_mshr.
  typedef struct packed {
    mpn_t   mpn;
    cslot_t cslot;
    ppa_t   ppa;       // first slot of the new plane page
    logic   relocate;
    ppa_t   expected;
    frame_t frame;     // relocation: first GC buffer frame of the page
  } map_update_t;

  // LOCATION EPOCHS
  typedef struct packed {
    logic   valid;
    epoch_t epoch;
  } epoch_event_t;

  // VICTIMS
  typedef enum logic [1:0] {
    VICTIM_DATA = 2'd0,  // fewest valid slots among closed data superblocks
    VICTIM_MAP  = 2'd1,  // fewest valid slots among closed map superblocks
    VICTIM_COLD = 2'd2   // lowest erase count among closed data superblocks
  } victim_kind_e;

  // found is clear when no closed superblock of the kind exists.
  typedef struct packed {
    logic found;
    victim_kind_e kind;
    sb_t sb;
    stream_e stream;
    logic [MM_SBCOUNT_W-1:0] valid;
    logic [MM_ERASE_W-1:0] erase;
    logic summary_lost;  // the summary is rebuilt from the tokens of its slots
  } gc_victim_t;

  typedef struct packed {
    logic closed_any;
    logic [MM_ERASE_W-1:0] closed_min;  // lowest erase count of closed data superblocks
    logic free_any;
    logic [MM_ERASE_W-1:0] free_max;  // highest erase count of free superblocks
    logic map_reserve_open;  // the map stream took its reserve and it is not refilled yet
    logic [MM_SB_W:0] map_closed;  // closed map superblocks
  } blk_gc_status_t;

  typedef struct packed {
    sb_t  sb;
    logic fail;  // some erase of the superblock failed
  } gc_erased_t;

  // RELOCATION
  // A map page takes four consecutive frames from frame and is swapped in the directory.
  typedef struct packed {
    logic map;
    logic [MM_LPN_W-1:0] id;  // LPN, or map page number
    version_t version;
    frame_t frame;
    ppa_t old_ppa;
  } gc_page_t;

  typedef struct packed {
    logic   map;
    frame_t frame;
    logic   cas_ok;
  } gc_page_done_t;

  typedef struct packed {
    ctx_t ctx;
    mpn_t mpn;
  } gc_gtd_lookup_t;

  // Swaps the directory entry of a lost map page from expected to the lost-page marker.
  typedef struct packed {
    mpn_t   mpn;
    ppa_t   expected;
    frame_t frame;     // first GC buffer frame of the page, returned on gtd_gc_done
  } gc_map_lost_t;

  localparam ppa_t MM_PPA_MAP_LOST = MM_PPA_UNC;

  typedef struct packed {
    ctx_t ctx;
    ppa_t ppa;
  } gtd_gc_loc_t;

  // GC STATISTICS EVENTS (pulses)
  typedef struct packed {
    logic victim;
    logic map_victim;
    logic wear_swap;
    logic erase;
    logic relocated;
    logic lost_swap;
    logic map_reserve_open;
    logic map_lost;  // a map page took the lost-page marker
  } gc_stat_t;

  // JOURNAL EVENTS
  // Units hand events to the journal writer, which adds the sequence number and the record layout.
  localparam int unsigned MM_JOURNAL_PAYLOAD_W = 96;

  typedef enum logic [3:0] {
    JR_NONE           = 4'd0,
    JR_TRIM           = 4'd1,
    JR_UNC            = 4'd2,
    JR_SB_OPEN        = 4'd3,
    JR_SB_CLOSE       = 4'd4,
    JR_SB_ERASE       = 4'd5,
    JR_SB_RETIRE      = 4'd6,
    JR_REMAP          = 4'd7,
    JR_DIR_DELTA      = 4'd8,
    JR_BLK_DELTA      = 4'd9,   // reserved, never written
    JR_CKPT_START     = 4'd10,
    JR_CKPT_ROOT      = 4'd11,
    JR_MAP_LOST       = 4'd12,
    JR_SB_ERASE_START = 4'd13
  } journal_kind_e;

  // Bits 36:0 of a block-table entry, the fields a remap sets
  typedef struct packed {
    logic [2:0] state;
    page_t switch_page;
    pblock_t spare;
    pblock_t pblock;
  } blk_map_t;

  // A remap carries the whole resulting entry, not the change, so that replay can set it.
  typedef struct packed {
    sb_t sb;
    die_t die;
    logic [MM_PLANE_W-1:0] plane;
    blk_map_t map;
  } journal_remap_t;

  typedef struct packed {
    journal_kind_e kind;
    logic [MM_JOURNAL_PAYLOAD_W-1:0] payload;  // a kind's struct or field, zero-extended
  } journal_event_t;

  // JOURNAL RECORDS
  localparam int unsigned MM_JOURNAL_SEQ_W = 20;
  localparam int unsigned MM_JOURNAL_CHECK_W = 8;
  localparam int unsigned MM_JOURNAL_RECORD_W = 128;
  localparam int unsigned MM_JOURNAL_SIZE_W = 24;  // bytes, up to 8 MiB
  localparam int unsigned MM_JOURNAL_RESERVE = 64;  // records kept from trims and marks
  localparam int unsigned MM_JOURNAL_REBUILD_ROOM = 256;  // records of a rebuild and its checkpoint
  localparam int unsigned MM_JOURNAL_ROOT_SBS = 5;  // superblocks in one root part

  // Check byte of a record, CRC-8 (polynomial 0x07, preset 0xFF) over the bits above it
  function automatic logic [MM_JOURNAL_CHECK_W-1:0] mm_journal_check(
      logic [MM_JOURNAL_RECORD_W-MM_JOURNAL_CHECK_W-1:0] bits);
    logic [7:0] crc;
    crc = 8'hFF;
    for (int bit_index = $bits(bits) - 1; bit_index >= 0; bit_index--) begin
      crc = (crc[7] ^ bits[bit_index]) ? {crc[6:0], 1'b0} ^ 8'h07 : {crc[6:0], 1'b0};
    end
    return crc;
  endfunction

  typedef logic [MM_JOURNAL_SEQ_W-1:0] journal_seq_t;

  typedef struct packed {
    journal_kind_e kind;
    journal_seq_t seq;
    logic [MM_JOURNAL_PAYLOAD_W-1:0] payload;
    logic [MM_JOURNAL_CHECK_W-1:0] check;
  } journal_record_t;

  typedef struct packed {
    lpn_t lpn;
    version_t version;
  } journal_trim_t;

  typedef struct packed {
    logic map;
    logic [MM_LPN_W-1:0] id;  // LPN, or map page number
    version_t version;
  } journal_unc_t;

  typedef struct packed {
    logic [MM_ERASE_W-1:0] erase;  // erase: count after the erase
    logic ckpt;  // open and close: a checkpoint superblock
    logic fail;  // erase: some block failed
    stream_e stream;  // open, close and erase start
    sb_t sb;
  } journal_sb_t;

  typedef struct packed {
    mpn_t mpn;
    ppa_t ppa;
  } journal_dir_t;

  typedef struct packed {
    version_t version;  // version counter when the record is made
    logic [2:0] cause;  // bit 0 flush, bit 1 high watermark, bit 2 superblock closes
    logic [31:0] number;
  } journal_start_t;

  typedef struct packed {
    journal_seq_t start;
    logic [2:0] part;
    logic last;
    logic [3:0] count;
    sb_t [MM_JOURNAL_ROOT_SBS-1:0] sbs;  // entry 0 in the low bits
  } journal_root_t;

  // Part 0 of a root. The image holds the block-table entries of its own superblock in one or two
  // slots, and each of those slots is read from the physical block named here.
  typedef struct packed {
    logic [2:0] zero;
    pblock_t [1:0] table_block;
    ppa_t ppa;  // first slot of the image
  } journal_image_t;

  // CHECKPOINT IMAGE
  localparam int unsigned MM_IMAGE_INDEX_W = 16;  // slot within one image
  localparam int unsigned MM_IMAGE_TABLE_SLOTS = 2;  // most slots of one superblock's entries

  // The block table of an image is written twice, and slot i of the second copy lies this many
  // slots after slot i of the first. A whole number of superblock pages keeps each copy on the die
  // and plane of the first, so the block that root part 0 names for an own-table slot holds both.
  function automatic int unsigned mm_image_copy_offset(int unsigned blk_slots, int unsigned dies,
                                                       int unsigned planes);
    int unsigned row;
    row = dies * planes * MM_SLOTS_PER_PAGE;
    return (blk_slots + row - 1) / row * row;
  endfunction

  // One program unit of an image. Beat b holds image slot index + b, and beats from the image end
  // on are pads. The token version of a slot is the checkpoint number above the slot index.
  typedef struct packed {
    logic [31:0] number;
    sb_t sb;
    page_t page;
    die_t die;
    logic [MM_IMAGE_INDEX_W-1:0] index;
  } image_unit_t;

  // JOURNAL STATISTICS EVENTS (pulses)
  typedef struct packed {
    logic checkpoint;  // root acknowledged
    logic record;  // record acknowledged
    logic full;  // a superblock or checkpoint record waits on a full journal
  } ckpt_stat_t;

  // REBUILD
  localparam int unsigned MM_REBUILD_WALK = 32;  // slots before the newest record that may be holes

  // One replayed journal record, in journal order
  typedef struct packed {
    journal_kind_e kind;
    journal_seq_t seq;
    logic [MM_JOURNAL_PAYLOAD_W-1:0] payload;
  } rebuild_event_t;

  // Laid out as the REBUILD_RESULT register
  typedef struct packed {
    journal_seq_t head;
    logic [5:0] reserved;
    logic table_lost;  // both copies of a block-table slot of the image were lost
    logic token_dropped;  // a scanned token named an LPN or map page past the map
    logic image_error;  // a slot of the root's image was unreadable or carried a wrong token
    logic error;  // the journal is inconsistent and nothing was replayed
    logic empty;  // no record was acknowledged
    logic root;  // the replay started from a complete root
  } rebuild_result_t;

  // Where mm_ckpt resumes the journal after a rebuild
  typedef struct packed {
    journal_seq_t slot;  // slot of the next record
    journal_seq_t seq;   // sequence number of the next record
    journal_seq_t tail;  // sequence number of the start record the replay began at
    logic [31:0] number;  // checkpoint number of the next start record
    logic image_valid;  // the root names an image
    sb_t image_sb;  // superblock of that image, released at the next root
  } rebuild_head_t;

  // A data token found at slot, judged by the token rule against the entry of its LPN
  typedef struct packed {
    ctx_t ctx;
    ppa_t slot;
    token_t token;
    entry_t entry;
    logic target_ok;  // the token of the slot the entry points to could be read
    token_t target;
    version_t stamp;  // of the map-page copy that holds the entry
    logic trim_valid;
    version_t trim;  // newest trim or uncorrectable mark of the LPN
  } rebuild_judge_t;

  typedef enum logic [1:0] {
    VERDICT_KEEP  = 2'd0,
    VERDICT_EMPTY = 2'd1,  // entry unmapped, token newer than the map-page copy and any trim
    VERDICT_NEWER = 2'd2   // entry points to another LPN or an older version
  } rebuild_verdict_e;

  // entry is the value the swap expects, and slot the value it writes
  typedef struct packed {
    ctx_t ctx;
    ppa_t slot;
    entry_t entry;
    rebuild_verdict_e verdict;
  } rebuild_verdict_t;

  // One swap of the rebuild, a scanned data token or a kept trim or data mark
  typedef struct packed {
    logic trim;
    logic mark;  // the trim is an uncorrectable mark
    logic page;  // the mark is one LPN of a map-page mark
    lpn_t lpn;
    version_t version;
    ppa_t slot;  // of a token
  } rebuild_swap_item_t;

  typedef struct packed {
    logic scanned;
    logic erased;  // erased in the replay and not opened again
    logic reused;  // erased in the replay and opened again
    logic closed;  // closed again after that, so every program of the new fill finished
    sb_t index;  // scan index, which places its slots in the token table
  } rebuild_sb_facts_t;

  localparam int unsigned MM_REBUILD_READ_ID = 64;  // line reads of the replay applier

  // State of a superblock after the replay
  typedef enum logic [2:0] {
    RB_SB_NONE    = 3'd0,  // no event of the superblock in the replay
    RB_SB_OPEN    = 3'd1,
    RB_SB_CLOSED  = 3'd2,
    RB_SB_FREE    = 3'd3,
    RB_SB_RETIRED = 3'd4,
    RB_SB_ERASING = 3'd5   // erase started, not known to have finished
  } rebuild_sb_state_e;

  typedef struct packed {
    logic scan;  // on the scan list
    rebuild_sb_state_e state;
    stream_e stream;  // of an open or close, 0 after an erase or retire
    logic ckpt;  // the last open or close carried the checkpoint flag
    logic image;  // holds the image that the root names
  } rebuild_sb_t;

  // A superblock erased in the replay and not opened again holds no live slot (DR-20), and neither
  // does a data victim whose erase started. A map victim is left to the map-page step, which
  // already drops a named copy that no longer reads, and a copy that still reads gives its stamp.
  // A superblock opened again after its erase holds live slots of the new fill only.
  // verilator lint_off UNUSEDSIGNAL
  function automatic rebuild_sb_facts_t mm_rebuild_facts(rebuild_sb_t state, logic erase_mark,
                                                         sb_t index);
    rebuild_sb_facts_t facts;
    facts = '0;
    facts.scanned = state.scan;
    facts.erased = state.state == RB_SB_FREE || state.state == RB_SB_RETIRED ||
        (state.state == RB_SB_ERASING && state.stream != STREAM_MAP);
    facts.reused = erase_mark && !facts.erased;
    facts.closed = state.state == RB_SB_CLOSED;
    facts.index = index;
    return facts;
  endfunction

  // The map can name a slot of such a superblock from a copy taken before the erase. An unreadable
  // slot of a superblock still open at the cut is most likely a program that the cut stopped,
  // which never had its compare-and-swap, so it is taken as a slot of another LPN. Once the
  // superblock is closed again every program of its new fill had finished, and such a slot is
  // judged as any unreadable slot of the LPN.
  function automatic logic mm_rebuild_reused_other(rebuild_sb_facts_t facts, fs_status_e status);
    return facts.reused && (status == FS_ERASED || (status != FS_OK && !facts.closed));
  endfunction

  // Only a slot that holds a token of the entry's own LPN, or counts as the LPN's unreadable slot,
  // is counted, and a swap that replaces any other sends no decrement for it
  function automatic logic mm_rebuild_uncounted(rebuild_sb_facts_t facts, fs_status_e status,
                                                token_t token, lpn_t lpn);
    return facts.erased || mm_rebuild_reused_other(facts, status) ||
        (facts.reused && status == FS_OK && !(token.kind == TOKEN_DATA && token.id == lpn));
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // CONFIGURATION FROM THE REGISTERS
  typedef struct packed {
    logic enable;
    logic [MM_DRAM_ADDR_W-1:0] cache_base;
    logic [MM_DRAM_ADDR_W-1:0] dir_base;
    logic [MM_DRAM_ADDR_W-1:0] blk_base;
    logic [MM_DRAM_ADDR_W-1:0] summary_base;
    logic [MM_DRAM_ADDR_W-1:0] gc_base;
    logic [MM_DRAM_ADDR_W-1:0] journal_base;
    logic [MM_DRAM_ADDR_W-1:0] wb_base;
    logic [MM_WB_SLOT_W-1:0] wb_slots;
    logic [MM_PAGE_COUNT_W-1:0] cold_pages;
    logic [15:0] pad_timeout;
    logic [4:0] dirty_ways;
    logic [MM_SB_W:0] free_low;
    logic [MM_SB_W:0] free_critical;
    logic [3:0] die_cap;
    logic [15:0] wear_threshold;
    logic [4:0] cache_ways;  // ways a miss may take in each set, 1 to 16
    logic [4:0] cache_set_bits;  // set-index bits in use, larger values mean all
    logic [MM_JOURNAL_SIZE_W-1:0] journal_size;  // bytes
    journal_seq_t journal_high;  // records
    logic [15:0] ckpt_closes;
    logic [MM_PBLOCK_W-1:0] spare_limit;  // spares of a plane that may be used
    logic format_keep;  // the format keeps grown bad blocks and retired superblocks
  } cfg_t;

  // STATISTICS EVENTS (pulses, at most one of each kind per cycle)
  typedef struct packed {
    logic command;
    logic page_op;
    logic map_hit;
    logic map_miss;
    logic writeback;
    logic programmed;
    logic flash_read;
    logic [MM_BEAT_W:0] slots;  // slots programmed by this program
    stream_e slots_stream;
    logic read_command;  // accepted without an error status
    logic write_command;
    logic trim_command;
    logic flush_command;
    logic read_page;
    logic write_page;
    logic trim_page;
    logic coalesced;
  } stat_t;

  // INTERRUPT EVENTS
  typedef struct packed {
    logic pool_empty;
    logic read_unc;
    lpn_t read_unc_lpn;
    logic map_unc;
    logic program_fail;
    logic erase_fail;
  } irq_event_t;

  // FAILURE HANDLING
  localparam pblock_t MM_NO_SPARE = 13'h1FFF;

  // switch_ok is clear when the stream has already handed out the last page of the die.
  typedef struct packed {
    prog_id_t prog;
    sb_t sb;
    page_t page;
    die_t die;
    logic [3:0] fail_mask;
    page_t switch_page;
    logic switch_ok;
  } fail_prog_t;

  typedef struct packed {
    prog_id_t   prog;
    logic [3:0] spared;   // failed planes that go on, on a spare or the old block
    logic [3:0] skipped;  // failed planes without a spare, left out for the rest of the superblock
  } fail_answer_t;

  typedef struct packed {
    sb_t sb;
    die_t die;
    logic [3:0] fail_mask;
  } fail_erase_t;

  // An erase remap takes switch page 0. spare_ok is clear when the plane has no spare left.
  typedef struct packed {
    sb_t sb;
    die_t die;
    logic [MM_PLANE_W-1:0] plane;
    pblock_t spare;
    page_t switch_page;
    page_t failed_page;
    logic erase;
    logic spare_ok;
  } fail_remap_t;

  // A spare that a format gave to a block, so mm_fail counts the plane past it
  typedef struct packed {
    die_t die;
    logic [MM_PLANE_W-1:0] plane;
    pblock_t spare;
  } blk_spare_t;

  typedef enum logic [1:0] {
    REMAP_WRITTEN = 2'd0,
    REMAP_COVERED = 2'd1,  // the failed page lies before a switch page already written
    REMAP_REFUSED = 2'd2   // no spare, or the spare itself failed
  } remap_result_e;

  // Statistics pulses
  typedef struct packed {
    logic prog_fail;
    logic erase_fail;
    logic retired;
    logic remap;
    pblock_t spares_left;  // a level, fewest spares left in any plane
  } fail_stat_t;

  // MM_SCHED LOCAL TYPES
  localparam int unsigned MM_SCHED_CLASS_W = 3;

  // Per-die queue classes, highest priority first. Host and GC reads take turns, and host programs
  // share with GC programs and erases by the throttle.
  typedef enum logic [MM_SCHED_CLASS_W-1:0] {
    SCHED_MAP_READ     = 3'd0,
    SCHED_HOST_READ    = 3'd1,
    SCHED_GC_READ      = 3'd2,
    SCHED_MAP_PROGRAM  = 3'd3,
    SCHED_HOST_PROGRAM = 3'd4,
    SCHED_GC_PROGRAM   = 3'd5,
    SCHED_ERASE        = 3'd6
  } sched_class_e;

  // ctx holds the requester context of a read or an erase and the prog id of a program.
  typedef struct packed {
    sched_class_e op_class;
    ctx_t ctx;
    sb_t sb;
    page_t page;
    logic [MM_PLANE_W-1:0] plane;
    logic [MM_SLOT_W-1:0] slot;
    logic whole_page;
    logic [3:0] plane_mask;
    frame_t dest;
  } sched_entry_t;

  typedef struct packed {
    sched_entry_t entry;
    die_t die;
  } sched_build_t;

  typedef struct packed {
    sched_class_e op_class;
    ctx_t ctx;
    die_t die;
  } sched_route_t;

  // MM_CMD AND MM_CSR LOCAL TYPES
  localparam int unsigned MM_CMD_OP_W = $clog2(MM_XLT_CREDITS_CMD);  // page-operation id

  typedef logic [MM_CMD_OP_W-1:0] cmd_op_t;

  typedef enum logic [1:0] {
    CMD_PAGE_READ  = 2'd0,
    CMD_PAGE_WRITE = 2'd1,
    CMD_PAGE_TRIM  = 2'd2
  } cmd_page_kind_e;

  // place is the DRAM frame of the next page for a read and its write-buffer slot for a write.
  typedef struct packed {
    cmd_tag_t tag;
    cmd_page_kind_e kind;
    lpn_t lpn;
    logic [MM_PAGE_COUNT_W-1:0] page;
    logic [MM_PAGE_COUNT_W-1:0] remaining;
    logic [MM_WB_SLOT_W-1:0] place;
    stream_e stream;
    ring_epoch_t ring_epoch;
  } cmd_active_t;

  typedef struct packed {
    logic [MM_WB_SLOT_W-1:0] place;
    stream_e stream;
    ring_epoch_t ring_epoch;
  } cmd_op_meta_t;

  typedef struct packed {
    cmd_tag_t tag;
    logic [MM_PAGE_COUNT_W-1:0] page;
    lpn_t lpn;
  } cmd_op_owner_t;

  typedef enum logic [1:0] {
    CMD_EVENT_DONE = 2'd0,
    CMD_EVENT_ZERO = 2'd1,
    CMD_EVENT_WB   = 2'd2,
    CMD_EVENT_UNC  = 2'd3
  } cmd_event_kind_e;

  typedef struct packed {
    cmd_op_t op;
    cmd_event_kind_e kind;
    wb_slot_t slot;
  } cmd_event_t;

  // MM_ALLOC LOCAL TYPES
  localparam int unsigned MM_UNIT_SLOTS_MAX = 16;  // slots of a four-plane program unit

  typedef enum logic [1:0] {
    ALLOC_KIND_DATA    = 2'd0,
    ALLOC_KIND_MAP     = 2'd1,
    ALLOC_KIND_SUMMARY = 2'd2,
    ALLOC_KIND_IMAGE   = 2'd3
  } alloc_kind_e;

  // fill counts the data or map slots of the unit, so beats at or above it are pads. A plane
  // missing from planes has run out of spares, and its beats are pads as well.
  typedef struct packed {
    stream_e stream;
    sb_t sb;
    page_t page;
    die_t die;
    logic [MM_BEAT_W:0] fill;
    logic [3:0] planes;
  } alloc_unit_t;

  // aux is the write-buffer slot of a host page or the cache slot of a map page.
  typedef struct packed {
    logic [MM_LPN_W-1:0] id;
    version_t version;
    logic [MM_WB_SLOT_W-1:0] aux;
  } alloc_slot_t;

  typedef struct packed {
    stream_e stream;
    logic [MM_PAGE_W+MM_DIE_W-1:0] unit;  // page * DIES + die
    logic [MM_UNIT_SLOTS_MAX-1:0][31:0] ids;
  } alloc_summary_t;

  // A slot of a failed plane, placed again in its stream from the same buffer
  typedef struct packed {
    stream_e stream;
    alloc_slot_t slot;
    logic gc;
    ppa_t old_ppa;
    ring_epoch_t ring_epoch;
  } alloc_replay_t;

  // MM_GTD AND MM_BLK LOCAL TYPES
  typedef struct packed {
    sb_t sb;
    die_t die;
    logic [MM_PLANE_W-1:0] plane;
  } blk_remap_t;

  typedef enum logic [2:0] {
    SB_FREE     = 3'd0,
    SB_OPEN     = 3'd1,
    SB_CLOSED   = 3'd2,
    SB_RESERVED = 3'd3,
    SB_VICTIM   = 3'd4
  } sb_state_e;

  typedef struct packed {
    sb_state_e state;
    stream_e stream;
    logic [MM_ERASE_W-1:0] erase;
  } sb_info_t;

  // MM_XLT AND MM_MSHR LOCAL TYPES
  localparam int unsigned MM_PIN_W = 8;  // a LOADING way keeps its miss id here
  localparam int unsigned MM_WB_CREDITS = 64;  // map write-backs between start and done
  localparam int unsigned MM_XLT_UPDATES = 16;  // updates past the tag compare
  localparam int unsigned MM_XLT_UPDATE_W = $clog2(MM_XLT_UPDATES);

  typedef enum logic [1:0] {
    TAG_INVALID  = 2'd0,
    TAG_LOADING  = 2'd1,
    TAG_RESIDENT = 2'd2,
    TAG_WRITING  = 2'd3
  } tag_state_e;

  typedef struct packed {
    mpn_t mpn;
    tag_state_e state;
    logic dirty;
    logic [MM_PIN_W-1:0] pin;
  } tag_way_t;

  typedef tag_way_t [MM_CACHE_WAYS-1:0] tag_row_t;

  typedef enum logic [2:0] {
    MSHR_OP_REPLAY    = 3'd0,
    MSHR_OP_FILL_DONE = 3'd1,
    MSHR_OP_UNPIN     = 3'd2,
    MSHR_OP_WB_DONE   = 3'd3,
    MSHR_OP_SWEEP     = 3'd4   // flush visit of the set in cslot
  } mshr_op_e;

  // unc installs the filled page dirty; req is used by a replay only.
  typedef struct packed {
    mshr_op_e kind;
    cslot_t cslot;
    logic unc;
    xlt_req_t req;
  } mshr_op_t;

  typedef enum logic [1:0] {
    MISS_TAKE     = 2'd0,
    MISS_COALESCE = 2'd1,
    MISS_PARK     = 2'd2
  } miss_kind_e;

  // Operations in the tag pipeline
  typedef enum logic [2:0] {
    XLT_REQUEST      = 3'd0,
    XLT_UNPIN_UPDATE = 3'd1,  // update finished, drop its pin and respond
    XLT_FILL_DONE    = 3'd2,
    XLT_UNPIN        = 3'd3,  // last waiter of a fill replayed
    XLT_WB_DONE      = 3'd4,
    XLT_SWEEP        = 3'd5   // flush visit: report the row, start one write-back
  } xlt_kind_e;

  typedef enum logic [1:0] {
    XLT_HIT      = 2'd0,
    XLT_COALESCE = 2'd1,
    XLT_TAKE     = 2'd2,
    XLT_PARK     = 2'd3
  } xlt_outcome_e;

  // Result of the tag compare; modify names the one way the row write changes.
  typedef struct packed {
    xlt_outcome_e outcome;
    logic modify;
    logic [MM_CWAY_W-1:0] modify_way;
    tag_way_t modify_entry;
    logic [MM_CWAY_W-1:0] hit_way;
    miss_id_t miss;
    logic any_set;
    logic wb_start;
    logic [MM_CWAY_W-1:0] wb_way;
    mpn_t wb_mpn;
    logic unpark;
    logic map_hit;
    logic map_miss;
  } xlt_decision_t;

  // A ring entry is a lookup read, or the line read of the update in table slot slot.
  typedef struct packed {
    logic update;
    logic [MM_XLT_UPDATE_W-1:0] slot;
    requester_e src;
    ctx_t ctx;
    lpn_t lpn;
    epoch_t epoch;
  } xlt_ring_entry_t;

  // A park with any_set goes to the shared retry list instead of the list of its set.
  typedef struct packed {
    miss_kind_e kind;
    miss_id_t miss;
    cslot_t cslot;
    mpn_t mpn;
    fence_t take;
    logic any_set;
    xlt_req_t req;
  } xlt_miss_t;

  // Tag-row events that the flush of mm_mshr follows, in pipeline order. A visit reports the
  // dirty and WRITING ways of its set, a done reports the way of a write-back done op.
  typedef struct packed {
    logic done;
    cslot_t cslot;
    logic [MM_CACHE_WAYS-1:0] dirty;
    logic [MM_CACHE_WAYS-1:0] writing;
  } map_sweep_t;

  // GEOMETRY HELPERS
  function automatic int unsigned mm_log2(int unsigned value);
    int unsigned result = 0;
    while ((32'd1 << result) < value) result++;
    return result;
  endfunction

  function automatic logic mm_is_pow2(int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  function automatic logic mm_geometry_ok(
      int unsigned channels, int unsigned ways, int unsigned planes, int unsigned pages_per_block,
      int unsigned superblocks, int unsigned cache_slots, int unsigned logical_pages);
    int unsigned slot_bits;
    slot_bits = MM_SLOT_W + mm_log2(planes) + mm_log2(channels * ways) + mm_log2(pages_per_block) +
        mm_log2(superblocks);
    return mm_is_pow2(
        channels
    ) && mm_is_pow2(
        ways
    ) && mm_is_pow2(
        planes
    ) && mm_is_pow2(
        pages_per_block
    ) && mm_is_pow2(
        superblocks
    ) && mm_is_pow2(
        cache_slots
    ) && channels >= 4 && channels <= 32 && ways >= 1 && ways <= 8 && planes >= 1 && planes <= 4 &&
        cache_slots >= 1024 && cache_slots <= 65536 && pages_per_block <= 256 && superblocks <= 4096
        && slot_bits <= MM_PPA_W && logical_pages > 0 && logical_pages < (32'd1 << slot_bits) - 2;
  endfunction

  // Map superblocks that the swaps of a rebuild can fill, each map page written back twice with
  // every unit padded
  function automatic int unsigned mm_swap_superblocks(
      int unsigned channels, int unsigned ways, int unsigned planes, int unsigned pages_per_block,
      int unsigned logical_pages);
    longint unsigned unit_slots;
    longint unsigned unit_count;
    longint unsigned summary_units;
    longint unsigned data_slots;
    longint unsigned map_pages;
    unit_slots = longint'(planes) * MM_SLOTS_PER_PAGE;
    unit_count = longint'(channels) * ways * pages_per_block;
    summary_units = (unit_count * unit_slots * 4 + unit_slots * 4096 - 1) / (unit_slots * 4096);
    data_slots = (unit_count - summary_units) * unit_slots;
    map_pages = (longint'(logical_pages) + longint'(MM_ENTRIES_PER_MAP_PAGE) - 1) /
        longint'(MM_ENTRIES_PER_MAP_PAGE);
    return 32'((2 * map_pages * MM_SLOTS_PER_PAGE * planes + data_slots - 1) / data_slots);
  endfunction

  // PPA FIELDS (slot, plane, die, page, superblock from least significant up)
  function automatic logic [MM_PLANE_W-1:0] mm_ppa_plane(ppa_t ppa, int unsigned plane_w);
    return MM_PLANE_W'((32'(ppa) >> MM_SLOT_W) & ((32'd1 << plane_w) - 1));
  endfunction

  function automatic die_t mm_ppa_die(ppa_t ppa, int unsigned plane_w, int unsigned die_w);
    return MM_DIE_W'((32'(ppa) >> (MM_SLOT_W + plane_w)) & ((32'd1 << die_w) - 1));
  endfunction

  function automatic page_t mm_ppa_page(ppa_t ppa, int unsigned plane_w, int unsigned die_w,
                                        int unsigned page_w);
    return MM_PAGE_W'((32'(ppa) >> (MM_SLOT_W + plane_w + die_w)) & ((32'd1 << page_w) - 1));
  endfunction

  function automatic sb_t mm_ppa_sb(ppa_t ppa, int unsigned plane_w, int unsigned die_w,
                                    int unsigned page_w);
    return MM_SB_W'(ppa >> (MM_SLOT_W + plane_w + die_w + page_w));
  endfunction

  function automatic ppa_t mm_ppa_make(
      sb_t sb, page_t page, die_t die, logic [MM_PLANE_W-1:0] plane, logic [MM_SLOT_W-1:0] slot,
      int unsigned plane_w, int unsigned die_w, int unsigned page_w);
    ppa_t ppa;
    ppa = MM_PPA_W'(sb);
    ppa = (ppa << page_w) | MM_PPA_W'(page & ((32'd1 << page_w) - 1));
    ppa = (ppa << die_w) | MM_PPA_W'(die & ((32'd1 << die_w) - 1));
    ppa = (ppa << plane_w) | MM_PPA_W'(plane & ((32'd1 << plane_w) - 1));
    ppa = (ppa << MM_SLOT_W) | MM_PPA_W'(slot);
    return ppa;
  endfunction

  function automatic mpn_t mm_lpn_mpn(lpn_t lpn);
    return MM_MPN_W'(lpn >> MM_MAP_INDEX_W);
  endfunction

endpackage
