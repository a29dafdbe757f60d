// Register block: APB slave, the crossing into the core and the core-side register map
//
// The APB side lives in bcf_regs_apb. On the core side a request is seen through a synchronizer, decoded,
// executed in one cycle and acknowledged with its read data and error flag. A table command only starts
// the table port, whose answer lands in TBL_DATA later. The core side holds the run-time settings struct,
// the interrupt cause and enable registers and the table-access registers. The mode sequencer applies a
// requested mode change once the affected queues have drained or been flushed.
module bcf_regs
  import bcf_pkg::*;
#(
    parameter bcf_cfg_t CFG = BCF_CFG_FULL,
    parameter type tbl_req_t = bcf_tbl_req_t,
    parameter type tbl_rsp_t = bcf_tbl_rsp_t,
    parameter type flush_t = bcf_voq_flush_t
) (
    input logic clk,
    input logic rst_n,
    input logic pclk,
    input logic presetn,
    input logic bridge_rst_n,

    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    output bcf_csr_t csr,
    output logic     irq,

    input logic [IRQ_COUNT-1:0] irq_event,
    input logic                 init_done,
    input logic [    LINKS-1:0] link_up,
    input logic [    LINKS-1:0] link_xoff_data,
    input logic [    LINKS-1:0] link_xoff_ctl,
    input logic [    NODES-1:0] ready_vec,

    output logic     tbl_req_valid,
    output tbl_req_t tbl_req,
    input  logic     tbl_rsp_valid,
    input  tbl_rsp_t tbl_rsp,

    // Mode sequencer
    input  logic   [CLASSES-1:0] classes_empty,
    input  logic   [  LINKS-1:0] tx_queues_empty,
    output logic   [CLASSES-1:0] mode_closed,
    output logic   [CLASSES-1:0] flush_classes,
    output flush_t               flush,
    output logic                 voq_flush_valid,
    input  logic                 voq_flush_ready,
    input  logic                 voq_flush_done,
    output logic                 mcast_flush_valid,
    input  logic                 mcast_flush_done,
    output logic                 buf_flush_valid,
    input  logic                 buf_flush_ready,
    input  logic                 buf_flush_done,
    output logic   [  LINKS-1:0] link_flush
);

  // Crossing
  logic        req_apb;
  logic [15:0] req_addr;
  logic        req_write;
  logic [31:0] req_wdata;
  logic [ 3:0] req_strb;
  logic        ack;
  logic [31:0] ack_rdata;
  logic        ack_error;
  logic        core_ready;

  bcf_regs_apb u_apb (
      .pclk            (pclk),
      .presetn         (presetn),
      .bridge_rst_n    (bridge_rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .req             (req_apb),
      .req_addr        (req_addr),
      .req_write       (req_write),
      .req_wdata       (req_wdata),
      .req_strb        (req_strb),
      .ack_async       (ack),
      .ack_rdata       (ack_rdata),
      .ack_error       (ack_error),
      .core_ready_async(core_ready)
  );

  // The request reads as raised until the synchronizer has sampled it. A short core reset can end
  // before the APB side has dropped the request it cut, and the core must not run that access.
  logic req;

  bcf_sync2 #(
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req_apb),
      .q    (req)
  );

  logic start;
  logic done;
  logic done_error;
  logic [31:0] done_rdata;
  logic table_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_ready <= 1'b0;
      ack <= 1'b0;
    end else begin
      if (!req) begin
        core_ready <= 1'b1;
        ack <= 1'b0;
      end
      if (done) begin
        ack <= 1'b1;
      end
    end
  end

  // The answer has no reset. The APB side may be taking it when rst_n falls, and it must see the
  // whole answer, not a mix with zeros. It is loaded with ack and read only while ack is seen.
  always_ff @(posedge clk) begin
    if (done) begin
      ack_rdata <= done_rdata;
      ack_error <= done_error;
    end
  end

  logic busy;

  assign start = req && core_ready && !ack && !busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (start) begin
      busy <= 1'b1;
    end else if (done) begin
      busy <= 1'b0;
    end
  end

  // Register offsets
  localparam logic [15:0] NODE_CFG = 16'h0010;
  localparam logic [15:0] STATUS = 16'h0014;
  localparam logic [15:0] CTRL = 16'h0018;
  localparam logic [15:0] MODE = 16'h0020;
  localparam logic [15:0] MODE_SHADOW = 16'h0024;
  localparam logic [15:0] LINK_MASK = 16'h0028;
  localparam logic [15:0] LINK_MASK_SHADOW = 16'h002c;
  localparam logic [15:0] MODE_CTRL = 16'h0030;
  localparam logic [15:0] DRAIN_TIMEOUT = 16'h0034;
  localparam logic [15:0] REORDER_TIMEOUT = 16'h0040;
  localparam logic [15:0] KEEPALIVE_INTERVAL = 16'h0044;
  localparam logic [15:0] LINK_UP_WORDS = 16'h0048;
  localparam logic [15:0] GATHER_WAIT = 16'h004c;
  localparam logic [15:0] REFRESH_PERIOD = 16'h0050;
  localparam logic [15:0] SLOW_THRESHOLD = 16'h0054;
  localparam logic [15:0] AGE_LIMIT = 16'h0058;
  localparam logic [15:0] WRITEOFF_LIMIT = 16'h005c;
  localparam logic [15:0] CONTROL_BOUND = 16'h0060;
  localparam logic [15:0] FLOW_LIMIT = 16'h0064;
  localparam logic [15:0] IDLE_LIMIT = 16'h0068;
  localparam logic [15:0] VOQ_CAP = 16'h006c;
  localparam logic [15:0] CLASS_STRICT = 16'h01c0;
  localparam logic [15:0] MCAST_SHARE = 16'h01c4;
  localparam logic [15:0] IRQ_CAUSE = 16'h0200;
  localparam logic [15:0] IRQ_ENABLE = 16'h0204;
  localparam logic [15:0] IRQ_STATUS = 16'h0208;
  localparam logic [15:0] LINK_UP = 16'h0210;
  localparam logic [15:0] LINK_XOFF = 16'h0214;
  localparam logic [15:0] READY_LO = 16'h0218;
  localparam logic [15:0] READY_HI = 16'h021c;
  localparam logic [15:0] TBL_ID = 16'h0300;
  localparam logic [15:0] TBL_INDEX = 16'h0304;
  localparam logic [15:0] TBL_DATA_LO = 16'h0308;
  localparam logic [15:0] TBL_DATA_HI = 16'h030c;
  localparam logic [15:0] TBL_CMD = 16'h0310;

  localparam int unsigned TABLE_TIMEOUT = 64;

  // Register state
  bcf_csr_t                 settings;
  logic     [         31:0] drain_timeout;
  logic                     mode_busy;
  logic                     mode_close;
  logic                     mode_apply;
  logic     [          3:0] mode_shadow;
  logic     [    LINKS-1:0] link_mask_shadow;
  logic                     mode_flushed;
  logic                     flush_start;
  logic     [IRQ_COUNT-1:0] irq_cause;
  logic     [IRQ_COUNT-1:0] irq_enable;
  logic     [          7:0] table_id;
  logic     [         15:0] table_index;
  logic     [         63:0] table_data;
  logic                     table_write;
  logic                     table_error;
  logic     [          6:0] table_timer;

  assign csr = settings;

  // Decode of the access in flight
  logic [15:0] address;
  logic [31:0] write_data;
  logic        write;
  logic [ 2:0] class_index;
  logic [ 1:0] dp_index;
  logic [31:0] read_data;
  logic        hit;
  logic        refused;

  assign address = req_addr;
  // Byte strobes merge the write into the current value
  for (genvar lane = 0; lane < 4; lane++) begin : g_strobe
    assign write_data[8*lane+:8] = req_strb[lane] ? req_wdata[8*lane+:8] : read_data[8*lane+:8];
  end
  assign write = req_write;
  assign class_index = address[4:2];
  assign dp_index = address[3:2];

  always_comb begin
    read_data = '0;
    hit = 1'b1;
    refused = 1'b0;
    unique casez (address)
      NODE_CFG: begin
        read_data = {22'd0, settings.incarnation, 2'd0, settings.node};
        refused   = write && settings.configured;
      end
      STATUS: read_data = {30'd0, settings.configured, init_done};
      CTRL: read_data = {31'd0, settings.enable};
      MODE: read_data = {28'd0, settings.credit, settings.classes8, settings.mode};
      MODE_SHADOW: begin
        read_data = {28'd0, mode_shadow};
        refused   = write && mode_busy;
      end
      LINK_MASK: read_data = {20'd0, settings.link_mask};
      LINK_MASK_SHADOW: begin
        read_data = {20'd0, link_mask_shadow};
        refused   = write && mode_busy;
      end
      MODE_CTRL: begin
        read_data = {22'd0, mode_flushed, mode_busy, 8'd0};
        refused   = write && mode_busy && req_strb[0] && req_wdata[0];
      end
      DRAIN_TIMEOUT: read_data = drain_timeout;
      REORDER_TIMEOUT: read_data = {16'd0, settings.reorder_timeout};
      KEEPALIVE_INTERVAL: read_data = {16'd0, settings.keepalive_interval};
      LINK_UP_WORDS: read_data = {24'd0, settings.link_up_words};
      GATHER_WAIT: read_data = {20'd0, settings.gather_wait};
      REFRESH_PERIOD: read_data = {16'd0, settings.refresh_period};
      SLOW_THRESHOLD: read_data = {23'd0, settings.slow_threshold};
      AGE_LIMIT: read_data = {12'd0, settings.age_limit};
      WRITEOFF_LIMIT: read_data = {12'd0, settings.writeoff_limit};
      CONTROL_BOUND: read_data = {16'd0, settings.control_bound};
      FLOW_LIMIT: read_data = {22'd0, settings.flow_limit};
      IDLE_LIMIT: read_data = {12'd0, settings.idle_limit};
      VOQ_CAP: read_data = {17'd0, settings.voq_cap};
      // GUARANTEED
      16'b0000_0000_100?_??00: read_data = {17'd0, settings.guaranteed[class_index]};
      // SHARED_THRESHOLD
      16'b0000_0000_101?_??00, 16'b0000_0000_110?_??00, 16'b0000_0000_111?_??00,
          16'b0000_0001_000?_??00:
      read_data = {17'd0, settings.shared_threshold[3'(address[7:4]-4'ha)][dp_index]};
      // PORT_RATE
      16'b0000_0001_001?_??00, 16'b0000_0001_010?_??00:
      read_data = {16'd0, settings.port_rate[4'(address[6:2]-5'h08)]};
      // PORT_SHARE
      16'b0000_0001_011?_??00, 16'b0000_0001_100?_??00:
      read_data = {19'd0, settings.port_share[4'(address[6:2]-5'h18)]};
      // CLASS_WEIGHT
      16'b0000_0001_101?_??00: read_data = {24'd0, settings.class_weight[class_index]};
      CLASS_STRICT: read_data = {24'd0, settings.class_strict};
      MCAST_SHARE: read_data = {19'd0, settings.mcast_share};
      // MCAST_RATE
      16'b0000_0001_111?_??00: read_data = {16'd0, settings.mcast_rate[class_index]};
      IRQ_CAUSE: read_data = 32'(irq_cause);
      IRQ_ENABLE: read_data = 32'(irq_enable);
      IRQ_STATUS: read_data = 32'(irq_cause & irq_enable);
      LINK_UP: read_data = 32'(link_up);
      LINK_XOFF: read_data = {4'd0, link_xoff_ctl, 4'd0, link_xoff_data};
      READY_LO: read_data = ready_vec[31:0];
      READY_HI: read_data = ready_vec[63:32];
      TBL_ID: begin
        read_data = {24'd0, table_id};
        refused   = write && table_wait;
      end
      TBL_INDEX: begin
        read_data = {16'd0, table_index};
        refused   = write && table_wait;
      end
      TBL_DATA_LO: begin
        read_data = table_data[31:0];
        refused   = write && table_wait;
      end
      TBL_DATA_HI: begin
        read_data = table_data[63:32];
        refused   = write && table_wait;
      end
      TBL_CMD: begin
        read_data = {22'd0, table_error, table_wait, 6'd0, table_write, 1'b0};
        refused   = write && table_wait;
      end
      default: hit = 1'b0;
    endcase
  end

  // Access completion
  logic        table_go;
  logic        hit_q;
  logic        refused_q;
  logic [31:0] read_q;

  assign table_go = start && hit && !refused && write && address == TBL_CMD && write_data[0];
  assign done = busy;
  assign done_error = !hit_q || refused_q;
  assign done_rdata = read_q;



  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hit_q <= 1'b0;
      refused_q <= 1'b0;
      read_q <= '0;
    end else if (start) begin
      hit_q <= hit;
      refused_q <= refused;
      read_q <= hit && !refused && !write ? read_data : '0;
    end
  end

  // Register writes
  logic do_write;

  assign do_write = start && hit && !refused && write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings <= '0;
      settings.mode <= MODE_FABRIC;
      settings.enable <= 1'b1;
      settings.link_mask <= '1;
      settings.classes8 <= 1'b1;
      settings.credit <= CREDIT_2K;
      settings.reorder_timeout <= 16'd2048;
      settings.keepalive_interval <= 16'd64;
      settings.link_up_words <= 8'd3;
      settings.gather_wait <= 12'd64;
      settings.refresh_period <= 16'd16384;
      settings.slow_threshold <= BACKLOG_W'(16);
      settings.age_limit <= 20'd65536;
      settings.writeoff_limit <= 20'd524288;
      settings.control_bound <= 16'd5120;
      settings.flow_limit <= 10'd1023;
      settings.idle_limit <= 20'd131072;
      settings.voq_cap <= BUF_W'(8192);
      for (int tc = 0; tc < CLASSES; tc++) begin
        settings.guaranteed[tc] <= BUF_W'(256);
        settings.shared_threshold[tc][0] <= BUF_W'(24576);
        settings.shared_threshold[tc][1] <= BUF_W'(20480);
        settings.shared_threshold[tc][2] <= BUF_W'(16384);
        settings.shared_threshold[tc][3] <= BUF_W'(12288);
        settings.class_weight[tc] <= 8'd1;
        settings.mcast_rate[tc] <= 16'd4096;
      end
      for (int port = 0; port < PORTS; port++) begin
        settings.port_rate[port]  <= 16'hffff;
        settings.port_share[port] <= STORE_W'(2048);
      end
      settings.mcast_share <= STORE_W'(1024);
      drain_timeout <= 32'd262144;
      mode_shadow <= {CREDIT_2K, 1'b1, MODE_FABRIC};
      link_mask_shadow <= '1;
      mode_flushed <= 1'b0;
      irq_enable <= '0;
      table_id <= '0;
      table_index <= '0;
      table_write <= 1'b0;
    end else begin
      if (do_write) begin
        unique casez (address)
          NODE_CFG: begin
            settings.node <= write_data[NODE_W-1:0];
            settings.incarnation <= write_data[9:8];
            settings.configured <= 1'b1;
          end
          CTRL: settings.enable <= write_data[0];
          MODE_SHADOW: mode_shadow <= write_data[3:0];
          LINK_MASK_SHADOW: link_mask_shadow <= write_data[LINKS-1:0];
          MODE_CTRL: mode_flushed <= write_data[0] ? 1'b0 : mode_flushed;
          DRAIN_TIMEOUT: drain_timeout <= write_data;
          REORDER_TIMEOUT: settings.reorder_timeout <= write_data[15:0];
          KEEPALIVE_INTERVAL: settings.keepalive_interval <= write_data[15:0];
          LINK_UP_WORDS: settings.link_up_words <= write_data[7:0];
          GATHER_WAIT: settings.gather_wait <= write_data[11:0];
          REFRESH_PERIOD: settings.refresh_period <= write_data[15:0];
          SLOW_THRESHOLD: settings.slow_threshold <= write_data[BACKLOG_W-1:0];
          AGE_LIMIT: settings.age_limit <= write_data[19:0];
          WRITEOFF_LIMIT: settings.writeoff_limit <= write_data[19:0];
          CONTROL_BOUND: settings.control_bound <= write_data[15:0];
          FLOW_LIMIT: settings.flow_limit <= write_data[9:0];
          IDLE_LIMIT: settings.idle_limit <= write_data[19:0];
          VOQ_CAP: settings.voq_cap <= write_data[BUF_W-1:0];
          16'b0000_0000_100?_??00: settings.guaranteed[class_index] <= write_data[BUF_W-1:0];
          16'b0000_0000_101?_??00, 16'b0000_0000_110?_??00, 16'b0000_0000_111?_??00,
            16'b0000_0001_000?_??00:
          settings.shared_threshold[3'(address[7:4]-4'ha)][dp_index] <= write_data[BUF_W-1:0];
          16'b0000_0001_001?_??00, 16'b0000_0001_010?_??00:
          settings.port_rate[4'(address[6:2]-5'h08)] <= write_data[15:0];
          16'b0000_0001_011?_??00, 16'b0000_0001_100?_??00:
          settings.port_share[4'(address[6:2]-5'h18)] <= write_data[STORE_W-1:0];
          16'b0000_0001_101?_??00: settings.class_weight[class_index] <= write_data[7:0];
          CLASS_STRICT: settings.class_strict <= write_data[CLASSES-1:0];
          MCAST_SHARE: settings.mcast_share <= write_data[STORE_W-1:0];
          16'b0000_0001_111?_??00: settings.mcast_rate[class_index] <= write_data[15:0];
          IRQ_ENABLE: irq_enable <= write_data[IRQ_COUNT-1:0];
          TBL_ID: table_id <= write_data[7:0];
          TBL_INDEX: table_index <= write_data[15:0];
          TBL_CMD: table_write <= write_data[1];
          default: ;
        endcase
      end

      // Spray stops using links that leave the mask as soon as the change starts
      if (mode_close) begin
        settings.link_mask <= settings.link_mask & link_mask_shadow;
      end
      if (flush_start) begin
        mode_flushed <= 1'b1;
      end
      if (mode_apply) begin
        settings.mode <= bcf_mode_e'(mode_shadow[0]);
        settings.classes8 <= mode_shadow[1];
        settings.credit <= bcf_credit_e'(mode_shadow[3:2]);
        settings.link_mask <= link_mask_shadow;
      end
    end
  end

  // Mode sequencer
  // A mode change drains the queues of the classes it disables (every class for a change of mode) and
  // the TX queues of links that leave the mask. What is still queued after DRAIN_TIMEOUT cycles is
  // flushed. bcf_voq_ctl and the multicast engine go first, and bcf_ing_buf frees the packets only
  // once both are done, because until then a pick or a copy job of a flushed class may still come.
  typedef enum logic [2:0] {
    SEQ_IDLE,
    SEQ_DRAIN,
    SEQ_FLUSH,
    SEQ_FLUSH_WAIT,
    SEQ_FLUSH_BUF,
    SEQ_FLUSH_BUF_WAIT,
    SEQ_APPLY
  } seq_state_e;

  seq_state_e               seq_state;
  logic                     mode_request;
  logic       [CLASSES-1:0] request_classes;
  logic       [  LINKS-1:0] request_links;
  logic       [CLASSES-1:0] drain_classes;
  logic       [  LINKS-1:0] drain_links;
  logic       [       31:0] drain_count;
  logic                     drained;
  logic                     voq_flushed;
  logic                     mcast_flushed;

  assign mode_busy = seq_state != SEQ_IDLE;
  assign mode_request = do_write && address == MODE_CTRL && write_data[0];
  assign mode_close = mode_request && (|request_classes || |request_links);
  assign mode_apply = seq_state == SEQ_APPLY;
  assign drained = (drain_classes & ~classes_empty) == '0 && (drain_links & ~tx_queues_empty) == '0;
  assign flush_start = seq_state == SEQ_DRAIN && !drained && drain_count >= drain_timeout;

  always_comb begin
    request_classes = '0;
    request_links   = settings.link_mask & ~link_mask_shadow;
    if (mode_shadow[0] != settings.mode) begin
      request_classes = '1;
      request_links   = settings.link_mask;
    end else if (settings.classes8 && !mode_shadow[1]) begin
      request_classes[CLASSES-1:CLASSES/2] = '1;
    end
  end

  // Admission stays closed through the apply cycle, so disabled classes never reopen. From the flush
  // on, packets of the closed classes that were admitted before the close are left to the flush of
  // bcf_ing_buf, so that the multicast engine takes no descriptor after its own flush.
  assign mode_closed = mode_busy ? drain_classes : '0;
  assign flush_classes = seq_state inside {SEQ_FLUSH, SEQ_FLUSH_WAIT, SEQ_FLUSH_BUF, SEQ_FLUSH_BUF_WAIT}
      ? drain_classes : '0;
  assign flush.classes = drain_classes;
  assign voq_flush_valid = seq_state == SEQ_FLUSH;
  assign buf_flush_valid = seq_state == SEQ_FLUSH_BUF;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state         <= SEQ_IDLE;
      drain_classes     <= '0;
      drain_links       <= '0;
      drain_count       <= '0;
      voq_flushed       <= 1'b0;
      mcast_flushed     <= 1'b0;
      mcast_flush_valid <= 1'b0;
      link_flush        <= '0;
    end else begin
      mcast_flush_valid <= flush_start && |drain_classes;
      link_flush        <= flush_start ? drain_links : '0;
      if (voq_flush_done) begin
        voq_flushed <= 1'b1;
      end
      if (mcast_flush_done) begin
        mcast_flushed <= 1'b1;
      end

      unique case (seq_state)
        SEQ_IDLE: begin
          if (mode_request) begin
            seq_state     <= mode_close ? SEQ_DRAIN : SEQ_APPLY;
            drain_classes <= request_classes;
            drain_links   <= request_links;
            drain_count   <= '0;
          end
        end
        SEQ_DRAIN: begin
          drain_count   <= drain_count + 1'b1;
          voq_flushed   <= 1'b0;
          mcast_flushed <= 1'b0;
          if (drained) begin
            seq_state <= SEQ_APPLY;
          end else if (flush_start) begin
            seq_state <= |drain_classes ? SEQ_FLUSH : SEQ_APPLY;
          end
        end
        SEQ_FLUSH: begin
          if (voq_flush_ready) begin
            seq_state <= SEQ_FLUSH_WAIT;
          end
        end
        SEQ_FLUSH_WAIT: begin
          if ((voq_flushed || voq_flush_done) && (mcast_flushed || mcast_flush_done)) begin
            seq_state <= SEQ_FLUSH_BUF;
          end
        end
        SEQ_FLUSH_BUF: begin
          if (buf_flush_ready) begin
            seq_state <= SEQ_FLUSH_BUF_WAIT;
          end
        end
        SEQ_FLUSH_BUF_WAIT: begin
          if (buf_flush_done) begin
            seq_state <= SEQ_APPLY;
          end
        end
        SEQ_APPLY: seq_state <= SEQ_IDLE;
        default:   seq_state <= SEQ_IDLE;
      endcase
    end
  end

  // Interrupt causes; a new event wins over a W1C of the same bit in one cycle
  logic mode_done;
  logic [IRQ_COUNT-1:0] clear;

  assign mode_done = mode_apply;
  // Unstrobed bytes clear nothing, so the strobe merge is not used here
  logic [31:0] strobe_mask;

  for (genvar lane = 0; lane < 4; lane++) begin : g_mask
    assign strobe_mask[8*lane+:8] = {8{req_strb[lane]}};
  end

  assign clear = do_write && address == IRQ_CAUSE ? IRQ_COUNT'(req_wdata & strobe_mask) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_cause <= '0;
      irq <= 1'b0;
    end else begin
      irq_cause <= (irq_cause & ~clear) | irq_event | (IRQ_COUNT'(mode_done) << IRQ_MODE_DONE);
      irq <= |(irq_cause & irq_enable);
    end
  end

  // Table access
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wait <= 1'b0;
      table_error <= 1'b0;
      table_timer <= '0;
      table_data <= '0;
      tbl_req_valid <= 1'b0;
      tbl_req <= '0;
    end else begin
      tbl_req_valid <= 1'b0;
      if (table_go) begin
        table_wait <= 1'b1;
        table_error <= 1'b0;
        table_timer <= '0;
        tbl_req_valid <= 1'b1;
        tbl_req.table_id <= bcf_table_e'(table_id);
        tbl_req.index <= table_index;
        tbl_req.write <= write_data[1];
        tbl_req.wdata <= table_data;
      end else if (do_write && address == TBL_DATA_LO) begin
        table_data[31:0] <= write_data;
      end else if (do_write && address == TBL_DATA_HI) begin
        table_data[63:32] <= write_data;
      end
      if (table_wait) begin
        table_timer <= table_timer + 1'b1;
        if (tbl_rsp_valid) begin
          table_wait  <= 1'b0;
          table_error <= tbl_rsp.error;
          table_data  <= tbl_rsp.error ? '0 : tbl_rsp.rdata;
        end else if (32'(table_timer) == TABLE_TIMEOUT - 1) begin
          table_wait  <= 1'b0;
          table_error <= 1'b1;
          table_data  <= '0;
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  table_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rsp_valid |-> table_wait);
  start_once :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> !start);
  ack_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> ack);
  request_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mode_request |-> !mode_busy);
  voq_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    voq_flush_valid && !voq_flush_ready |=> voq_flush_valid);
  buf_flush_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_flush_valid && !buf_flush_ready |=> buf_flush_valid);
  voq_flush_answered_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n) voq_flush_done |-> seq_state == SEQ_FLUSH_WAIT);
  mcast_flush_answered_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    mcast_flush_done |-> seq_state inside {SEQ_FLUSH, SEQ_FLUSH_WAIT});
  buf_flush_answered_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_flush_done |-> seq_state == SEQ_FLUSH_BUF_WAIT);
  buffers_flushed_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_flush_valid |-> voq_flushed && mcast_flushed);

  // Mode changes of the test plan
  cover_mode_to_mesh :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_apply && settings.mode == MODE_FABRIC && mode_shadow[0] == MODE_MESH);
  cover_mode_to_fabric :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_apply && settings.mode == MODE_MESH && mode_shadow[0] == MODE_FABRIC);
  cover_classes_to_4 :
  cover property (@(posedge clk) disable iff (!rst_n) mode_apply && settings.classes8 && !mode_shadow[1]);
  cover_classes_to_8 :
  cover property (@(posedge clk) disable iff (!rst_n) mode_apply && !settings.classes8 && mode_shadow[1]);
  cover_credit_size_change :
  cover property (@(posedge clk) disable iff (!rst_n) mode_apply && settings.credit != mode_shadow[3:2]);
  // Taken at the request, because the close has already cut the live mask down by the apply step
  cover_link_leaves_mask :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_request && (settings.link_mask & ~link_mask_shadow) != '0);
  cover_link_joins_mask :
  cover property (@(posedge clk) disable iff (!rst_n)
    mode_apply && (~settings.link_mask & link_mask_shadow) != '0);
  cover_mode_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush_start && drain_classes != '0);
  cover_reorder_timeout_change :
  cover property (@(posedge clk) disable iff (!rst_n)
    do_write && address == REORDER_TIMEOUT && write_data[15:0] != settings.reorder_timeout);
`endif

endmodule
