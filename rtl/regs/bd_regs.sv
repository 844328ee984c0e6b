module bd_regs
  import bd_pkg::*;
#(
    parameter int NUM_ERR_SRC = 8
) (
    input logic clk,
    input logic apb_rst_n,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    // fields use the low nine bits of a write
    // verilator lint_off UNUSEDSIGNAL
    input logic [APB_DATA_W-1:0] apb_pwdata,
    // verilator lint_on UNUSEDSIGNAL
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    input cluster_t cluster_id,
    input epoch_t epoch,
    bd_init_if.user init,
    bd_cfg_if.regs cfg,
    input logic [NUM_ERR_SRC-1:0] err_valid,
    input err_rec_t [NUM_ERR_SRC-1:0] err_rec,
    output logic irq
);

  localparam int CNT_W = 16;
  localparam int LOG_DEPTH = 16;
  localparam int LEVEL_W = $clog2(LOG_DEPTH + 1);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_BACKOFF_BASE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ESC_THRESHOLD = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ECC_INJECT = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_CLEAR = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_STATUS = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_POP = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA0 = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA1 = 12'h03c;
  localparam logic [APB_ADDR_W-1:0] REG_LOG_DATA2 = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE = 12'h080;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4244_4c32;
  localparam logic [APB_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [7:0] BACKOFF_BASE_RESET = 8'd16;
  localparam logic [ATTEMPT_W-1:0] ESC_THRESHOLD_RESET = 4'd4;

  logic access;
  logic write;
  logic mapped;
  logic writable;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] record_word[3];

  logic log_enable_q;
  logic [7:0] backoff_base_q;
  logic [ATTEMPT_W-1:0] esc_threshold_q;
  logic [1:0] inject_bits_q;
  logic inject_pulse_q;
  logic [NUM_ERR_CLASSES-1:0] irq_enable_q;

  logic log_pop;
  logic [NUM_ERR_CLASSES-1:0] class_clear;
  logic overflow_clear;
  logic [NUM_ERR_CLASSES-1:0] irq_clear;
  logic head_valid;
  err_rec_t head;
  logic [LEVEL_W-1:0] level;
  logic [CNT_W-1:0] overflow_count;
  logic [NUM_ERR_CLASSES-1:0][CNT_W-1:0] class_count;
  logic [NUM_ERR_CLASSES-1:0] irq_status;

  // apb handshake, zero wait states outside reset
  assign apb_pready = apb_rst_n;
  assign access = apb_psel && apb_penable && apb_rst_n;
  assign write = access && apb_pwrite && mapped && writable;

  // head record as software reads it, zero when the log is empty
  assign record_word[0] = head_valid ? {
    1'b1,
    head.core,
    head.src_node,
    3'b000,
    head.msg_type,
    5'b00000,
    head.source,
    3'b000,
    head.syndrome
  } : '0;
  assign record_word[1] = head_valid ? head.addr[31:0] : '0;
  assign record_word[2] = head_valid ? {24'h000000, head.addr[LINE_ADDR_W-1:32]} : '0;

  // address decode
  always_comb begin
    mapped = 1'b1;
    writable = 1'b0;
    read_value = '0;
    case (apb_paddr)
      REG_ID: read_value = ID_VALUE;
      REG_VERSION: read_value = VERSION_VALUE;
      REG_CTRL: begin
        writable = 1'b1;
        read_value[0] = log_enable_q;
      end
      REG_STATUS: begin
        read_value[0] = init.fabric_open;
        read_value[1] = init.ports_open;
        read_value[5:4] = epoch;
        read_value[10:8] = cluster_id;
      end
      REG_BACKOFF_BASE: begin
        writable = 1'b1;
        read_value[7:0] = backoff_base_q;
      end
      REG_ESC_THRESHOLD: begin
        writable = 1'b1;
        read_value[ATTEMPT_W-1:0] = esc_threshold_q;
      end
      REG_ECC_INJECT: begin
        writable = 1'b1;
        read_value[1:0] = inject_bits_q;
      end
      REG_IRQ_STATUS: begin
        writable = 1'b1;
        read_value[NUM_ERR_CLASSES-1:0] = irq_status;
      end
      REG_IRQ_ENABLE: begin
        writable = 1'b1;
        read_value[NUM_ERR_CLASSES-1:0] = irq_enable_q;
      end
      REG_CNT_CLEAR: writable = 1'b1;
      REG_LOG_STATUS: begin
        read_value[LEVEL_W-1:0] = level;
        read_value[16+:CNT_W]   = overflow_count;
      end
      REG_LOG_POP: writable = 1'b1;
      REG_LOG_DATA0: read_value = record_word[0];
      REG_LOG_DATA1: read_value = record_word[1];
      REG_LOG_DATA2: read_value = record_word[2];
      default: begin
        mapped = 1'b0;
        for (int c = 0; c < NUM_ERR_CLASSES; c++) begin
          if (apb_paddr == REG_CNT_BASE + APB_ADDR_W'(4 * c)) begin
            mapped = 1'b1;
            read_value[CNT_W-1:0] = class_count[c];
          end
        end
      end
    endcase
  end

  assign apb_prdata  = read_value;
  assign apb_pslverr = access && (!mapped || (apb_pwrite && !writable));

  // read-write fields
  always_ff @(posedge clk) begin
    if (!apb_rst_n) begin
      log_enable_q <= 1'b1;
      backoff_base_q <= BACKOFF_BASE_RESET;
      esc_threshold_q <= ESC_THRESHOLD_RESET;
      inject_bits_q <= '0;
      inject_pulse_q <= 1'b0;
      irq_enable_q <= '0;
    end else begin
      inject_pulse_q <= write && (apb_paddr == REG_ECC_INJECT) && apb_pwdata[8];
      if (write) begin
        case (apb_paddr)
          REG_CTRL: log_enable_q <= apb_pwdata[0];
          REG_BACKOFF_BASE: backoff_base_q <= apb_pwdata[7:0];
          REG_ESC_THRESHOLD: esc_threshold_q <= apb_pwdata[ATTEMPT_W-1:0];
          REG_ECC_INJECT: inject_bits_q <= apb_pwdata[1:0];
          REG_IRQ_ENABLE: irq_enable_q <= apb_pwdata[NUM_ERR_CLASSES-1:0];
          default: ;
        endcase
      end
    end
  end

  // strobes into the log
  assign log_pop = write && (apb_paddr == REG_LOG_POP) && apb_pwdata[0];
  assign class_clear = (write && (apb_paddr == REG_CNT_CLEAR)) ? apb_pwdata[NUM_ERR_CLASSES-1:0] : '0;
  assign overflow_clear = write && (apb_paddr == REG_CNT_CLEAR) && apb_pwdata[8];
  assign irq_clear = (write && (apb_paddr == REG_IRQ_STATUS)) ? apb_pwdata[NUM_ERR_CLASSES-1:0] : '0;

  bd_err_log #(
      .NUM_ERR_SRC(NUM_ERR_SRC),
      .LOG_DEPTH(LOG_DEPTH),
      .CNT_W(CNT_W)
  ) u_log (
      .clk(clk),
      .rst_n(apb_rst_n),
      .err_valid(err_valid),
      .err_rec(err_rec),
      .log_enable(log_enable_q),
      .pop(log_pop),
      .head_valid(head_valid),
      .head(head),
      .level(level),
      .overflow_count(overflow_count),
      .overflow_clear(overflow_clear),
      .class_count(class_count),
      .class_clear(class_clear),
      .irq_status(irq_status),
      .irq_clear(irq_clear),
      .irq_enable(irq_enable_q),
      .irq(irq)
  );

  // settings out
  assign cfg.cluster_id = cluster_id;
  assign cfg.epoch = epoch;
  assign cfg.backoff_base = backoff_base_q;
  assign cfg.esc_threshold = esc_threshold_q;
  assign cfg.ecc_inject_valid = inject_pulse_q;
  assign cfg.ecc_inject_bits = inject_bits_q;

endmodule
