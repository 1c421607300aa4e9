`include "lh_defs.vh"

module lh_csr_ras (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                apb_access,
    input  wire                                apb_write,
    input  wire [          `LH_APB_ADDR_W-1:0] apb_addr,
    input  wire [                        31:0] apb_wdata,
    input  wire                                apb_strb_all,
    input  wire                                lock,
    output reg  [                        31:0] read_data,
    output reg                                 mapped,
    output wire                                write_error,
    input  wire [               `LH_SUBCH-1:0] ecc_event_valid,
    input  wire [      `LH_SUBCH*`LH_EV_W-1:0] ecc_event,
    input  wire [               `LH_SUBCH-1:0] scrub_pass_event,
    output wire [                         3:0] irq_set,
    output wire [     `LH_SUBCH*`LH_RANKS-1:0] mark_valid,
    output wire [   4*`LH_SUBCH*`LH_RANKS-1:0] mark_device,
    output wire                                cfg_scrub_enable,
    output wire [                        23:0] cfg_scrub_interval
);

  localparam SUBCH = `LH_SUBCH;
  localparam RANKS = `LH_RANKS;
  localparam DEVICES = `LH_DEVICES;
  localparam MARK_COUNT_W = 8;
  localparam CNT_W = 32;
  localparam ROW_W = `LH_ROW_W;

  localparam [3:0] LAST_DEVICE = DEVICES - 1;
  localparam [23:0] RESET_SCRUB_INTERVAL = 24'd16384;

  // irq_set bits
  localparam IRQ_ECC_EC = 0;
  localparam IRQ_MARK_AUTO = 1;
  localparam IRQ_LOG_OVERFLOW = 2;
  localparam IRQ_SCRUB_PASS = 3;

  // log info word
  localparam INFO_TYPE = 0;
  localparam INFO_SOURCE = 2;
  localparam INFO_SUB = 4;
  localparam INFO_RANK = 5;
  localparam INFO_DEVICE = 8;
  localparam INFO_BG = 12;
  localparam INFO_BANK = 16;
  localparam INFO_COL = 24;

  // mark register fields, one byte per rank
  localparam MARK_VALID = 0;
  localparam MARK_DEVICE = 4;

  // events since the last clear, saturating where the log overflows
  localparam [1:0] LOG_FULL = 2'd2;

  wire                           write_en;
  reg                            reg_read_only;
  reg                            reg_lockable;
  wire [              SUBCH-1:0] write_mark;
  wire                           write_mark_cfg;
  wire                           write_log_status;
  wire                           log_clear;
  wire                           write_scrub_ctrl;
  wire                           write_scrub_interval;
  wire [              SUBCH-1:0] ec_count_clear;

  reg  [        MARK_COUNT_W-1:0] threshold_reg;
  reg                             scrub_enable_reg;
  reg  [                    23:0] scrub_interval_reg;

  wire [        SUBCH*RANKS-1:0] mark_valid_all;
  wire [      4*SUBCH*RANKS-1:0] mark_device_all;
  wire [              SUBCH-1:0] event_ec;
  wire [              SUBCH-1:0] auto_marked;
  wire [          2*CNT_W-1:0]   ec_count_value;
  wire [          2*32-1:0]      mark_value;

  // log
  wire [             SUBCH*32-1:0] event_info;
  wire [          SUBCH*ROW_W-1:0] event_row;
  reg  [                      31:0] first_info_reg;
  reg  [                      31:0] first_info_next;
  reg  [                 ROW_W-1:0] first_row_reg;
  reg  [                 ROW_W-1:0] first_row_next;
  reg  [                      31:0] latest_info_reg;
  reg  [                      31:0] latest_info_next;
  reg  [                 ROW_W-1:0] latest_row_reg;
  reg  [                 ROW_W-1:0] latest_row_next;
  reg                               overflow_reg;
  reg                               overflow_next;
  reg  [                       1:0] log_count_reg;
  reg  [                       1:0] log_count_next;

  // register access
  assign write_error = mapped && apb_write && (reg_read_only || (lock && reg_lockable));
  assign write_en = apb_access && apb_write && mapped && !write_error && apb_strb_all;

  always @(*) begin
    read_data = 32'd0;
    mapped = 1'b1;
    reg_read_only = 1'b0;
    reg_lockable = 1'b0;
    case (apb_addr)
      `LH_REG_MARK0: begin
        read_data = mark_value[0+:32];
        reg_lockable = 1'b1;
      end
      `LH_REG_MARK1: begin
        read_data = mark_value[32+:32];
        reg_lockable = 1'b1;
      end
      `LH_REG_MARK_CFG: begin
        read_data[MARK_COUNT_W-1:0] = threshold_reg;
        reg_lockable = 1'b1;
      end
      `LH_REG_ECC_EC0: read_data = ec_count_value[0+:CNT_W];
      `LH_REG_ECC_EC1: read_data = ec_count_value[CNT_W+:CNT_W];
      `LH_REG_LOG_STATUS: read_data[0] = overflow_reg;
      `LH_REG_LOG_FIRST_INFO: begin
        read_data = first_info_reg;
        reg_read_only = 1'b1;
      end
      `LH_REG_LOG_FIRST_ROW: begin
        read_data[ROW_W-1:0] = first_row_reg;
        reg_read_only = 1'b1;
      end
      `LH_REG_LOG_LATEST_INFO: begin
        read_data = latest_info_reg;
        reg_read_only = 1'b1;
      end
      `LH_REG_LOG_LATEST_ROW: begin
        read_data[ROW_W-1:0] = latest_row_reg;
        reg_read_only = 1'b1;
      end
      `LH_REG_SCRUB_CTRL: read_data[0] = scrub_enable_reg;
      `LH_REG_SCRUB_INTERVAL: read_data[23:0] = scrub_interval_reg;
      default: mapped = 1'b0;
    endcase
  end

  assign write_mark_cfg = write_en && (apb_addr == `LH_REG_MARK_CFG);
  assign write_log_status = write_en && (apb_addr == `LH_REG_LOG_STATUS);
  assign log_clear = write_log_status && apb_wdata[0];
  assign write_scrub_ctrl = write_en && (apb_addr == `LH_REG_SCRUB_CTRL);
  assign write_scrub_interval = write_en && (apb_addr == `LH_REG_SCRUB_INTERVAL);

  // direct registers
  always @(posedge clk) begin
    if (!rst_n) begin
      threshold_reg <= {MARK_COUNT_W{1'b0}};
      scrub_enable_reg <= 1'b0;
      scrub_interval_reg <= RESET_SCRUB_INTERVAL;
    end else begin
      if (write_mark_cfg) begin
        threshold_reg <= apb_wdata[MARK_COUNT_W-1:0];
      end
      if (write_scrub_ctrl) begin
        scrub_enable_reg <= apb_wdata[0];
      end
      if (write_scrub_interval) begin
        scrub_interval_reg <= apb_wdata[23:0];
      end
    end
  end

  // marks, automatic marking and erasure counts per subchannel
  genvar sub;
  genvar rank;
  genvar device;
  generate
    for (sub = 0; sub < 2; sub = sub + 1) begin : g_sub
      if (sub < SUBCH) begin : g_present
        wire              event_valid;
        wire [       1:0] event_type;
        wire [       3:0] event_device;
        wire              event_rank;
        wire              event_ce;
        reg  [ CNT_W-1:0] ec_count_reg;

        assign event_valid = ecc_event_valid[sub];
        assign event_type = ecc_event[sub*`LH_EV_W+`LH_EV_TYPE+:2];
        assign event_device = ecc_event[sub*`LH_EV_W+`LH_EV_DEVICE+:4];
        assign event_rank = (RANKS > 1) ? ecc_event[sub*`LH_EV_W+`LH_EV_ADDR+`LH_A_RANK] : 1'b0;
        assign event_ce = event_valid && (event_type == `LH_EV_TYPE_CE);
        assign event_ec[sub] = event_valid && (event_type == `LH_EV_TYPE_EC);
        assign write_mark[sub] = write_en && (apb_addr == `LH_REG_MARK0 + 4 * sub);
        assign ec_count_clear[sub] = write_en && (apb_addr == `LH_REG_ECC_EC0 + 4 * sub);

        // a clear and an event in one cycle leave a count of one
        always @(posedge clk) begin
          if (!rst_n) begin
            ec_count_reg <= {CNT_W{1'b0}};
          end else if (ec_count_clear[sub]) begin
            ec_count_reg <= {{(CNT_W - 1) {1'b0}}, event_ec[sub]};
          end else if (event_ec[sub] && !(&ec_count_reg)) begin
            ec_count_reg <= ec_count_reg + 1'b1;
          end
        end

        assign ec_count_value[sub*CNT_W+:CNT_W] = ec_count_reg;

        wire [RANKS-1:0] rank_marked;

        for (rank = 0; rank < 2; rank = rank + 1) begin : g_rank
          if (rank < RANKS) begin : g_present
            reg                mark_valid_reg;
            reg  [        3:0] mark_device_reg;
            wire               mark_in_force;
            wire               rank_hit;
            wire [DEVICES-1:0] threshold_hit;
            wire               auto_mark;

            assign mark_in_force = mark_valid_reg && (mark_device_reg <= LAST_DEVICE);
            assign rank_hit = event_ce && (event_rank == rank);

            // counters of corrected bursts per device, cleared by a MARK_CFG write
            for (device = 0; device < DEVICES; device = device + 1) begin : g_device
              reg  [MARK_COUNT_W-1:0] count_reg;
              wire                    count_hit;
              wire [MARK_COUNT_W-1:0] count_plus;

              assign count_hit = rank_hit && (event_device == device) && !write_mark_cfg;
              assign count_plus = count_reg + 1'b1;
              assign threshold_hit[device] = count_hit && (threshold_reg != {MARK_COUNT_W{1'b0}})
                  && (count_plus == threshold_reg) && !(&count_reg);

              always @(posedge clk) begin
                if (!rst_n) begin
                  count_reg <= {MARK_COUNT_W{1'b0}};
                end else if (write_mark_cfg) begin
                  count_reg <= {MARK_COUNT_W{1'b0}};
                end else if (count_hit && !(&count_reg)) begin
                  count_reg <= count_plus;
                end
              end
            end

            // a register write in the same cycle wins over an automatic mark
            assign auto_mark = (|threshold_hit) && !mark_in_force && !write_mark[sub];

            always @(posedge clk) begin
              if (!rst_n) begin
                mark_valid_reg  <= 1'b0;
                mark_device_reg <= 4'd0;
              end else if (write_mark[sub]) begin
                mark_valid_reg  <= apb_wdata[8*rank+MARK_VALID];
                mark_device_reg <= apb_wdata[8*rank+MARK_DEVICE+:4];
              end else if (auto_mark) begin
                mark_valid_reg  <= 1'b1;
                mark_device_reg <= event_device;
              end
            end

            assign rank_marked[rank] = auto_mark;
            assign mark_valid_all[sub*RANKS+rank] = mark_valid_reg;
            assign mark_device_all[(sub*RANKS+rank)*4+:4] = mark_device_reg;
            assign mark_value[sub*32+8*rank+:8] = {mark_device_reg, 3'd0, mark_valid_reg};
          end else begin : g_absent
            assign mark_value[sub*32+8*rank+:8] = 8'd0;
          end
        end

        assign auto_marked[sub] = |rank_marked;
        assign mark_value[sub*32+16+:16] = 16'd0;
      end else begin : g_absent
        assign ec_count_value[sub*CNT_W+:CNT_W] = {CNT_W{1'b0}};
        assign mark_value[sub*32+:32] = 32'd0;
      end
    end
  endgenerate

  assign mark_valid = mark_valid_all;
  assign mark_device = mark_device_all;

  // log records of this cycle's events
  generate
    for (sub = 0; sub < SUBCH; sub = sub + 1) begin : g_event_info
      wire [`LH_EV_W-1:0] record;
      wire [ `LH_A_W-1:0] addr;
      reg  [        31:0] info;
      wire                sub_bank_unused;

      assign record = ecc_event[sub*`LH_EV_W+:`LH_EV_W];
      assign addr = record[`LH_EV_ADDR+:`LH_A_W];
      assign sub_bank_unused = ^addr[`LH_A_SB+:`LH_SB_W];

      always @(*) begin
        info = 32'd0;
        info[INFO_TYPE+:2] = record[`LH_EV_TYPE+:2];
        info[INFO_SOURCE+:2] = record[`LH_EV_SOURCE+:2];
        info[INFO_SUB] = (sub == 1);
        info[INFO_RANK] = addr[`LH_A_RANK];
        info[INFO_DEVICE+:4] = record[`LH_EV_DEVICE+:4];
        info[INFO_BG+:`LH_BGF_W] = addr[`LH_A_BG+:`LH_BGF_W];
        info[INFO_BANK+:`LH_BANK_W] = addr[`LH_A_BANK+:`LH_BANK_W];
        info[INFO_COL+:`LH_COL_W] = addr[`LH_A_COL+:`LH_COL_W];
      end

      assign event_info[sub*32+:32] = info;
      assign event_row[sub*ROW_W+:ROW_W] = addr[`LH_A_ROW+:ROW_W];
    end
  endgenerate

  // first and latest record, subchannel 0 taken first, a clear before this cycle's events
  always @(*) begin : log_update
    integer s;
    reg [1:0] count;

    count = log_clear ? 2'd0 : log_count_reg;
    overflow_next = log_clear ? 1'b0 : overflow_reg;
    first_info_next = log_clear ? 32'd0 : first_info_reg;
    first_row_next = log_clear ? {ROW_W{1'b0}} : first_row_reg;
    latest_info_next = log_clear ? 32'd0 : latest_info_reg;
    latest_row_next = log_clear ? {ROW_W{1'b0}} : latest_row_reg;

    for (s = 0; s < SUBCH; s = s + 1) begin
      if (ecc_event_valid[s]) begin
        if (count == 2'd0) begin
          first_info_next = event_info[s*32+:32];
          first_row_next  = event_row[s*ROW_W+:ROW_W];
        end
        if (count == LOG_FULL) begin
          overflow_next = 1'b1;
        end else begin
          count = count + 1'b1;
        end
        latest_info_next = event_info[s*32+:32];
        latest_row_next  = event_row[s*ROW_W+:ROW_W];
      end
    end

    log_count_next = count;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      first_info_reg  <= 32'd0;
      first_row_reg   <= {ROW_W{1'b0}};
      latest_info_reg <= 32'd0;
      latest_row_reg  <= {ROW_W{1'b0}};
      overflow_reg    <= 1'b0;
      log_count_reg   <= 2'd0;
    end else begin
      first_info_reg  <= first_info_next;
      first_row_reg   <= first_row_next;
      latest_info_reg <= latest_info_next;
      latest_row_reg  <= latest_row_next;
      overflow_reg    <= overflow_next;
      log_count_reg   <= log_count_next;
    end
  end

  // interrupts
  assign irq_set[IRQ_ECC_EC] = |event_ec;
  assign irq_set[IRQ_MARK_AUTO] = |auto_marked;
  assign irq_set[IRQ_LOG_OVERFLOW] = overflow_next && !overflow_reg;
  assign irq_set[IRQ_SCRUB_PASS] = |scrub_pass_event;

  assign cfg_scrub_enable = scrub_enable_reg;
  assign cfg_scrub_interval = scrub_interval_reg;

endmodule
