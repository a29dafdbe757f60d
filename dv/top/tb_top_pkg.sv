// Register map, check log and link-word helpers of the top-level register testbench
package tb_top_pkg;
  import bcf_pkg::*;

  // Register offsets
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BRIDGE = 16'h0004;
  localparam logic [15:0] REG_NODE_CFG = 16'h0010;
  localparam logic [15:0] REG_STATUS = 16'h0014;
  localparam logic [15:0] REG_CTRL = 16'h0018;
  localparam logic [15:0] REG_MODE = 16'h0020;
  localparam logic [15:0] REG_MODE_SHADOW = 16'h0024;
  localparam logic [15:0] REG_LINK_MASK = 16'h0028;
  localparam logic [15:0] REG_LINK_MASK_SHADOW = 16'h002C;
  localparam logic [15:0] REG_MODE_CTRL = 16'h0030;
  localparam logic [15:0] REG_DRAIN_TIMEOUT = 16'h0034;
  localparam logic [15:0] REG_REORDER_TIMEOUT = 16'h0040;
  localparam logic [15:0] REG_KEEPALIVE_INTERVAL = 16'h0044;
  localparam logic [15:0] REG_LINK_UP_WORDS = 16'h0048;
  localparam logic [15:0] REG_GATHER_WAIT = 16'h004C;
  localparam logic [15:0] REG_REFRESH_PERIOD = 16'h0050;
  localparam logic [15:0] REG_SLOW_THRESHOLD = 16'h0054;
  localparam logic [15:0] REG_AGE_LIMIT = 16'h0058;
  localparam logic [15:0] REG_WRITEOFF_LIMIT = 16'h005C;
  localparam logic [15:0] REG_CONTROL_BOUND = 16'h0060;
  localparam logic [15:0] REG_FLOW_LIMIT = 16'h0064;
  localparam logic [15:0] REG_IDLE_LIMIT = 16'h0068;
  localparam logic [15:0] REG_VOQ_CAP = 16'h006C;
  localparam logic [15:0] REG_GUARANTEED = 16'h0080;
  localparam logic [15:0] REG_SHARED_THRESHOLD = 16'h00A0;
  localparam logic [15:0] REG_PORT_RATE = 16'h0120;
  localparam logic [15:0] REG_PORT_SHARE = 16'h0160;
  localparam logic [15:0] REG_CLASS_WEIGHT = 16'h01A0;
  localparam logic [15:0] REG_CLASS_STRICT = 16'h01C0;
  localparam logic [15:0] REG_MCAST_SHARE = 16'h01C4;
  localparam logic [15:0] REG_MCAST_RATE = 16'h01E0;
  localparam logic [15:0] REG_IRQ_CAUSE = 16'h0200;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0204;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0208;
  localparam logic [15:0] REG_LINK_UP = 16'h0210;
  localparam logic [15:0] REG_LINK_XOFF = 16'h0214;
  localparam logic [15:0] REG_READY_LO = 16'h0218;
  localparam logic [15:0] REG_READY_HI = 16'h021C;
  localparam logic [15:0] REG_TBL_ID = 16'h0300;
  localparam logic [15:0] REG_TBL_INDEX = 16'h0304;
  localparam logic [15:0] REG_TBL_DATA_LO = 16'h0308;
  localparam logic [15:0] REG_TBL_DATA_HI = 16'h030C;
  localparam logic [15:0] REG_TBL_CMD = 16'h0310;

  // Field values
  localparam logic [31:0] ID_VALUE = 32'hBCF0_0100;
  localparam logic [31:0] CORE_READY = 32'h1;
  localparam logic [31:0] STATUS_INIT_DONE = 32'h1;
  localparam logic [31:0] STATUS_CONFIGURED = 32'h2;
  localparam logic [31:0] MODE_CTRL_REQUEST = 32'h001;
  localparam logic [31:0] MODE_CTRL_BUSY = 32'h100;
  localparam logic [31:0] MODE_CTRL_FLUSHED = 32'h200;
  localparam logic [31:0] TBL_CMD_GO = 32'h001;
  localparam logic [31:0] TBL_CMD_WRITE = 32'h002;
  localparam logic [31:0] TBL_CMD_BUSY = 32'h100;
  localparam logic [31:0] TBL_CMD_ERROR = 32'h200;
  localparam logic [31:0] MODE_RESET = 32'h6;
  localparam logic [31:0] LINK_MASK_ALL = 32'hFFF;
  localparam int unsigned KEEPALIVE_RESET = 64;
  localparam int unsigned INIT_CYCLES = 16384;

  // Table entries used here
  localparam logic [15:0] ING_PACKETS = 16'h0000;
  localparam logic [15:0] ING_DROP_FIRST = 16'h0002;
  localparam logic [15:0] ING_DROP_BAD_LENGTH = 16'h0007;
  localparam logic [15:0] ING_DROP_LAST = 16'h0009;
  localparam logic [15:0] ING_FLUSHED = 16'h0100;
  localparam logic [15:0] ING_BUFFER_GAUGE = 16'h0101;
  localparam logic [15:0] ING_UNICAST_CELLS = 16'h0300;
  localparam logic [7:0] LINK_LCW_SENT = 8'h02;
  localparam logic [7:0] LINK_LCW_RECEIVED = 8'h05;
  localparam logic [7:0] LINK_LCW_CRC_ERRORS = 8'h07;
  localparam logic [7:0] LINK_DOWN_EVENTS = 8'h0B;
  localparam logic [15:0] CTL_PEER_INC = 16'h0100;
  localparam logic [15:0] EGR_PACKETS_SENT = 16'h0100;
  localparam logic [15:0] PORT_CREDIT_SNAPSHOT = 16'h8000;
  localparam logic [15:0] PORT_CREDIT_TAKE = 16'hFFFF;
  localparam int unsigned CREDIT_ISSUED = 0;
  localparam int unsigned CREDIT_CONSUMED = 1;
  localparam int unsigned CREDIT_RETURNED = 2;
  localparam int unsigned CREDIT_WRITTEN_OFF = 3;
  localparam int unsigned CREDIT_OUTSTANDING = 4;

  typedef enum int unsigned {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_ONCE,
    ACCESS_W1C,
    ACCESS_MIXED
  } access_e;

  // One register of the map. reset_known is clear where the map gives no reset value.
  typedef struct {
    logic [15:0] addr;
    string       name;
    access_e     access;
    logic [31:0] mask;
    logic [31:0] reset;
    bit          reset_known;
  } reg_info_t;

  reg_info_t register_map[$];

  // Outcome of one APB transfer
  typedef struct {
    bit          done;
    bit          error;
    logic [31:0] rdata;
    int unsigned waits;
  } apb_result_t;

  function automatic void add_register(input logic [15:0] addr, input string name,
                                       input access_e access, input logic [31:0] mask,
                                       input logic [31:0] reset, input bit reset_known = 1'b1);
    reg_info_t info;
    info.addr = addr;
    info.name = name;
    info.access = access;
    info.mask = mask;
    info.reset = reset;
    info.reset_known = reset_known;
    register_map.push_back(info);
  endfunction

  // STATUS and BRIDGE are listed with their values once the core is up and initialized
  function automatic void build_register_map();
    register_map.delete();
    add_register(REG_ID, "ID", ACCESS_RO, '0, ID_VALUE);
    add_register(REG_BRIDGE, "BRIDGE", ACCESS_RO, '0, CORE_READY);
    add_register(REG_NODE_CFG, "NODE_CFG", ACCESS_ONCE, 32'h33F, '0);
    add_register(REG_STATUS, "STATUS", ACCESS_RO, '0, STATUS_INIT_DONE);
    add_register(REG_CTRL, "CTRL", ACCESS_RW, 32'h1, 32'h1);
    add_register(REG_MODE, "MODE", ACCESS_RO, '0, MODE_RESET);
    add_register(REG_MODE_SHADOW, "MODE_SHADOW", ACCESS_RW, 32'hF, MODE_RESET);
    add_register(REG_LINK_MASK, "LINK_MASK", ACCESS_RO, '0, LINK_MASK_ALL);
    add_register(REG_LINK_MASK_SHADOW, "LINK_MASK_SHADOW", ACCESS_RW, 32'hFFF, LINK_MASK_ALL);
    add_register(REG_MODE_CTRL, "MODE_CTRL", ACCESS_MIXED, '0, '0);
    add_register(REG_DRAIN_TIMEOUT, "DRAIN_TIMEOUT", ACCESS_RW, 32'hFFFF_FFFF, 262144);
    add_register(REG_REORDER_TIMEOUT, "REORDER_TIMEOUT", ACCESS_RW, 32'hFFFF, 2048);
    add_register(REG_KEEPALIVE_INTERVAL, "KEEPALIVE_INTERVAL", ACCESS_RW, 32'hFFFF,
                 KEEPALIVE_RESET);
    add_register(REG_LINK_UP_WORDS, "LINK_UP_WORDS", ACCESS_RW, 32'hFF, 3);
    add_register(REG_GATHER_WAIT, "GATHER_WAIT", ACCESS_RW, 32'hFFF, 64);
    add_register(REG_REFRESH_PERIOD, "REFRESH_PERIOD", ACCESS_RW, 32'hFFFF, 16384);
    add_register(REG_SLOW_THRESHOLD, "SLOW_THRESHOLD", ACCESS_RW, 32'h1FF, 16);
    add_register(REG_AGE_LIMIT, "AGE_LIMIT", ACCESS_RW, 32'hF_FFFF, 65536);
    add_register(REG_WRITEOFF_LIMIT, "WRITEOFF_LIMIT", ACCESS_RW, 32'hF_FFFF, 524288);
    add_register(REG_CONTROL_BOUND, "CONTROL_BOUND", ACCESS_RW, 32'hFFFF, 5120);
    add_register(REG_FLOW_LIMIT, "FLOW_LIMIT", ACCESS_RW, 32'h3FF, 1023);
    add_register(REG_IDLE_LIMIT, "IDLE_LIMIT", ACCESS_RW, 32'hF_FFFF, 131072);
    add_register(REG_VOQ_CAP, "VOQ_CAP", ACCESS_RW, 32'h7FFF, 8192);
    for (int c = 0; c < CLASSES; c++) begin
      add_register(REG_GUARANTEED + 16'(4 * c), $sformatf("GUARANTEED[%0d]", c), ACCESS_RW,
                   32'h7FFF, 256);
    end
    for (int c = 0; c < CLASSES; c++) begin
      for (int dp = 0; dp < DPS; dp++) begin
        add_register(REG_SHARED_THRESHOLD + 16'(16 * c + 4 * dp), $sformatf(
                     "SHARED_THRESHOLD[%0d][%0d]", c, dp), ACCESS_RW, 32'h7FFF,
                     32'(24576 - 4096 * dp));
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      add_register(REG_PORT_RATE + 16'(4 * p), $sformatf("PORT_RATE[%0d]", p), ACCESS_RW, 32'hFFFF,
                   32'hFFFF);
    end
    for (int p = 0; p < PORTS; p++) begin
      add_register(REG_PORT_SHARE + 16'(4 * p), $sformatf("PORT_SHARE[%0d]", p), ACCESS_RW,
                   32'h1FFF, 2048);
    end
    for (int c = 0; c < CLASSES; c++) begin
      add_register(REG_CLASS_WEIGHT + 16'(4 * c), $sformatf("CLASS_WEIGHT[%0d]", c), ACCESS_RW,
                   32'hFF, 1);
    end
    add_register(REG_CLASS_STRICT, "CLASS_STRICT", ACCESS_RW, 32'hFF, 0);
    add_register(REG_MCAST_SHARE, "MCAST_SHARE", ACCESS_RW, 32'h1FFF, 1024);
    for (int c = 0; c < CLASSES; c++) begin
      add_register(REG_MCAST_RATE + 16'(4 * c), $sformatf("MCAST_RATE[%0d]", c), ACCESS_RW,
                   32'hFFFF, 4096);
    end
    add_register(REG_IRQ_CAUSE, "IRQ_CAUSE", ACCESS_W1C, 32'h1FF, 0);
    add_register(REG_IRQ_ENABLE, "IRQ_ENABLE", ACCESS_RW, 32'h1FF, 0);
    add_register(REG_IRQ_STATUS, "IRQ_STATUS", ACCESS_RO, '0, 0);
    add_register(REG_LINK_UP, "LINK_UP", ACCESS_RO, '0, 0);
    add_register(REG_LINK_XOFF, "LINK_XOFF", ACCESS_RO, '0, 0);
    add_register(REG_READY_LO, "READY_LO", ACCESS_RO, '0, 0);
    add_register(REG_READY_HI, "READY_HI", ACCESS_RO, '0, 0);
    add_register(REG_TBL_ID, "TBL_ID", ACCESS_RW, 32'hFF, 0);
    add_register(REG_TBL_INDEX, "TBL_INDEX", ACCESS_RW, 32'hFFFF, 0);
    add_register(REG_TBL_DATA_LO, "TBL_DATA_LO", ACCESS_RW, 32'hFFFF_FFFF, 0, 1'b0);
    add_register(REG_TBL_DATA_HI, "TBL_DATA_HI", ACCESS_RW, 32'hFFFF_FFFF, 0, 1'b0);
    add_register(REG_TBL_CMD, "TBL_CMD", ACCESS_MIXED, '0, 0, 1'b0);
  endfunction

  function automatic bit is_mapped(input logic [15:0] addr);
    foreach (register_map[i]) begin
      if (register_map[i].addr == {addr[15:2], 2'b00}) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string register_name(input logic [15:0] addr);
    foreach (register_map[i]) begin
      if (register_map[i].addr != {addr[15:2], 2'b00}) continue;
      if (addr[1:0] != 2'b00) return $sformatf("%s (paddr 0x%04h)", register_map[i].name, addr);
      return register_map[i].name;
    end
    return $sformatf("0x%04h", addr);
  endfunction

  function automatic bit is_apb_domain(input logic [15:0] addr);
    return {addr[15:2], 2'b00} == REG_ID || {addr[15:2], 2'b00} == REG_BRIDGE;
  endfunction

  // Set as the power-up resets fall. The monitors ignore the random outputs of the clocks before.
  bit powered_up = 1'b0;

  // Data cells taken from every link, for the cell stream checker
  logic [CELL_W-1:0] sent_data_cells[$];

  // Nodes that a test plays as remote adapters. The fabric model reaches them, hands the adapter's
  // cells for them to the test and sends the test's cells on the link they are queued for.
  logic [NODES-1:0] remote_nodes = '0;
  logic [CELL_W-1:0] remote_cells[$];
  logic [CELL_W-1:0] injected_cells[LINKS][$];

  // Multicast cells and their payload bytes over all links
  longint unsigned mcast_cells_seen = 0;
  longint unsigned mcast_payload_seen = 0;

  // Check log
  string failures[$];
  int unsigned checks = 0;

  int unsigned repeats[string];

  function automatic void check(input bit ok, input string text);
    checks++;
    if (!ok) begin
      failures.push_back($sformatf("[%0t] %s", $time, text));
      $display("[%0t] ERROR %s", $time, text);
    end
  endfunction

  // Per-cycle monitors report the first failure under a key and count the rest
  function automatic void fail_once(input string key, input string text);
    if (repeats.exists(key)) begin
      repeats[key]++;
      return;
    end
    repeats[key] = 0;
    check(1'b0, text);
  endfunction

  // Credit ledger of the adapter's VOQs toward itself, taken from the cells on its TX links. A grant
  // is seen before the source takes it, and a data cell or a returned total after the source has
  // spent or given back the credit, so sent plus returned never passes granted while every VOQ
  // spends and returns only the balance it holds. A grant that the source drops only adds slack.
  // The records start again at each core reset, and a test turns the check on.
  typedef struct {
    longint unsigned granted;
    longint unsigned sent;
    longint unsigned returned;
    logic [RETURN_TOTAL_W-1:0] total;
  } ledger_entry_t;

  ledger_entry_t ledger[int unsigned];
  bit ledger_checked = 1'b0;
  int unsigned ledger_faults = 0;

  function automatic void ledger_clear();
    ledger.delete();
  endfunction

  function automatic void ledger_touch(input int unsigned voq);
    if (!ledger.exists(voq)) ledger[voq] = '{granted: 0, sent: 0, returned: 0, total: '0};
  endfunction

  function automatic void ledger_check(input int unsigned voq, input string what);
    if (!ledger_checked) return;
    if (ledger[voq].sent + ledger[voq].returned <= ledger[voq].granted) return;
    ledger_faults++;
    if (ledger_faults > 10) return;
    check(1'b0, $sformatf(
          "VOQ %0d (node %0d port %0d class %0d) after %s: %0d cells sent and %0d returned of %0d granted",
          voq, voq / 128, (voq / 8) % 16, voq % 8, what, ledger[voq].sent, ledger[voq].returned,
          ledger[voq].granted));
  endfunction

  function automatic logic [MSG_W-1:0] cell_message(input logic [CELL_W-1:0] cell_data,
                                                    input int unsigned index);
    return cell_data[8*(WORD_BYTES+4*index)+:MSG_W];
  endfunction

  function automatic void ledger_take(input logic [CELL_W-1:0] cell_data,
                                      input logic [NODE_W-1:0] own_node);
    bcf_cell_hdr_t header;
    bcf_msg_grant_t grant;
    bcf_msg_return_t give_back;
    logic [MSG_W-1:0] message;
    logic [RETURN_TOTAL_W-1:0] step;
    int unsigned voq;
    header = cell_data[WORD_W-1:0];
    if (header.kind == KIND_DATA) begin
      if (header.mcast) return;
      voq = int'({header.dst, header.port, header.tc});
      ledger_touch(voq);
      ledger[voq].sent++;
      ledger_check(voq, "a data cell");
      return;
    end
    for (int index = 0; index < int'(header.len) / 4; index++) begin
      message = cell_message(cell_data, index);
      if (message[MSG_W-1]) continue;
      grant = message;
      give_back = message;
      if (grant.kind == MSG_GRANT && header.dst == own_node) begin
        voq = int'({header.src, grant.port, grant.tc});
        ledger_touch(voq);
        ledger[voq].granted += longint'(grant.cells_m1) + 1;
      end else if (give_back.kind == MSG_RETURN) begin
        voq = int'({header.dst, give_back.port, give_back.tc});
        ledger_touch(voq);
        step = give_back.total - ledger[voq].total;
        if (step != 0 && step < 512) begin
          ledger[voq].returned += longint'(step);
          ledger[voq].total = give_back.total;
          ledger_check(voq, $sformatf("a return of %0d cells with total %0d", give_back.cells,
                                      give_back.total));
        end
      end
    end
  endfunction

  // zlib CRC-32, reflected polynomial 0xEDB88320
  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] value;
    value = crc ^ {24'h0, data};
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      value = value[0] ? ((value >> 1) ^ 32'hEDB8_8320) : (value >> 1);
    end
    return value;
  endfunction

  // CRC of the first 16 x words bytes of a cell, with bytes 12 to 15 taken as zero
  function automatic logic [31:0] cell_crc(input logic [CELL_W-1:0] cell_data,
                                           input int unsigned words);
    logic [31:0] crc;
    logic [ 7:0] data;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < 16 * words; index++) begin
      data = (index >= 12 && index < 16) ? 8'h00 : cell_data[8*index+:8];
      crc  = crc32_byte(crc, data);
    end
    return ~crc;
  endfunction

  // CRC of bytes 0 to 11 of a link-control word
  function automatic logic [31:0] lcw_crc(input logic [WORD_W-1:0] word);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    for (int index = 0; index < 12; index++) crc = crc32_byte(crc, word[8*index+:8]);
    return ~crc;
  endfunction

  function automatic logic [WORD_W-1:0] make_lcw(
      input bcf_sender_e sender, input logic [NODE_W-1:0] node, input logic xoff_data,
      input logic xoff_ctl, input logic reach_valid, input logic [NODES-1:0] reach,
      input logic [7:0] keepalive);
    bcf_lcw_t lcw;
    lcw = '0;
    lcw.kind = KIND_LINK;
    lcw.sender = sender;
    lcw.node = node;
    lcw.xoff_data = xoff_data;
    lcw.xoff_ctl = xoff_ctl;
    lcw.reach_valid = reach_valid;
    lcw.reach = reach;
    lcw.keepalive = keepalive;
    lcw.crc = lcw_crc(lcw);
    return lcw;
  endfunction

  function automatic int unsigned cell_words(input logic [PAYLOAD_W-1:0] len);
    return 1 + (int'(len) + 15) / 16;
  endfunction

  // Packet bytes are a function of the packet id, with the id itself in bytes 0 to 3
  function automatic logic [7:0] packet_byte(input int unsigned id, input int unsigned index);
    logic [31:0] mixed;
    if (index < 4) return id[8*index+:8];
    mixed = (id * 32'h9E37_79B1) ^ (index * 32'h85EB_CA6B);
    return mixed[23:16] ^ mixed[7:0];
  endfunction

endpackage
