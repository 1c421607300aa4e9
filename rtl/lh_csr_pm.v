`include "lh_defs.vh"

module lh_csr_pm #(
    parameter SUBCH = `LH_SUBCH,
    parameter RANKS = `LH_RANKS
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`LH_APB_ADDR_W-1:0] reg_addr,
    input  wire                      reg_write,
    input  wire [              31:0] reg_wdata,
    output reg                       reg_hit,
    output reg                       reg_read_only,
    output reg                       reg_lockable,
    output reg  [              31:0] reg_rdata,
    input  wire [ 2*SUBCH*RANKS-1:0] pm_state,
    input  wire [         SUBCH-1:0] ev_pd_entry,
    input  wire [         SUBCH-1:0] ev_sr_entry,
    input  wire [       4*SUBCH-1:0] gate_enable,
    output wire                      cfg_pd_en,
    output wire                      cfg_sr_en,
    output wire [              15:0] cfg_pd_idle,
    output wire [              23:0] cfg_sr_idle,
    output wire [               7:0] cfg_t_pd,
    output wire [               7:0] cfg_t_xp,
    output wire [               7:0] cfg_t_cpded,
    output wire [               7:0] cfg_t_csl,
    output wire [               9:0] cfg_t_xs,
    output wire [              11:0] cfg_t_xs_dll,
    output wire [               8:0] power_exit_next,
    output wire [               9:0] t_xs_next
);

  // offsets of the power group
  localparam [`LH_APB_ADDR_W-1:0] REG_PM_CTRL = 12'h280;
  localparam [`LH_APB_ADDR_W-1:0] REG_PM_PD_IDLE = 12'h284;
  localparam [`LH_APB_ADDR_W-1:0] REG_PM_SR_IDLE = 12'h288;
  localparam [`LH_APB_ADDR_W-1:0] REG_PM_STATUS = 12'h28C;
  localparam [`LH_APB_ADDR_W-1:0] REG_T_PD = 12'h290;
  localparam [`LH_APB_ADDR_W-1:0] REG_T_XP = 12'h294;
  localparam [`LH_APB_ADDR_W-1:0] REG_T_CPDED = 12'h298;
  localparam [`LH_APB_ADDR_W-1:0] REG_T_CSL = 12'h29C;
  localparam [`LH_APB_ADDR_W-1:0] REG_T_XS = 12'h2A0;
  localparam [`LH_APB_ADDR_W-1:0] REG_T_XS_DLL = 12'h2A4;
  localparam [`LH_APB_ADDR_W-1:0] REG_COUNT_FIRST = 12'h2C0;
  localparam [`LH_APB_ADDR_W-1:0] REG_COUNT_LAST = 12'h2DC;

  // reset values, the test configuration
  localparam [15:0] RESET_PD_IDLE = 16'd256;
  localparam [23:0] RESET_SR_IDLE = 24'd16384;
  localparam [7:0] RESET_T_PD = 8'd3;
  localparam [7:0] RESET_T_XP = 8'd3;
  localparam [7:0] RESET_T_CPDED = 8'd2;
  localparam [7:0] RESET_T_CSL = 8'd4;
  localparam [9:0] RESET_T_XS = 10'd98;
  localparam [11:0] RESET_T_XS_DLL = 12'd256;

  localparam [1:0] STATE_PD = 2'd1;
  localparam [1:0] STATE_SR = 2'd2;

  // counters in offset order from PM_PD_ENTRIES
  localparam CNT_PD_ENTRIES = 0;
  localparam CNT_SR_ENTRIES = 1;
  localparam CNT_PD_CYCLES = 2;
  localparam CNT_SR_CYCLES = 3;
  localparam CNT_OFF_FIRST = 4;
  localparam CNT_N = 8;
  localparam CNT_W = 32;
  localparam INC_W = 3;

  integer i;
  integer g;

  reg pd_en_reg;
  reg sr_en_reg;
  reg [15:0] pd_idle_reg;
  reg [23:0] sr_idle_reg;
  reg [7:0] t_pd_reg;
  reg [7:0] t_xp_reg;
  reg [7:0] t_cpded_reg;
  reg [7:0] t_csl_reg;
  reg [9:0] t_xs_reg;
  reg [11:0] t_xs_dll_reg;
  wire [CNT_N*CNT_W-1:0] count_value;

  wire wdata_unused = ^reg_wdata[31:24];
  wire [2:0] count_index = reg_addr[4:2];
  wire in_counters = (reg_addr >= REG_COUNT_FIRST) && (reg_addr <= REG_COUNT_LAST);
  wire write_counter = reg_write && in_counters;

  // status, two bits per rank at 4s + 2r
  reg [31:0] status_value;

  always @(*) begin
    status_value = 32'd0;
    for (i = 0; i < SUBCH * RANKS; i = i + 1) begin
      status_value[4*(i/RANKS)+2*(i%RANKS)+:2] = pm_state[2*i+:2];
    end
  end

  always @(*) begin
    reg_rdata = 32'd0;
    reg_hit = 1'b1;
    reg_read_only = 1'b0;
    reg_lockable = 1'b0;
    case (reg_addr)
      REG_PM_CTRL: begin
        reg_rdata[0] = pd_en_reg;
        reg_rdata[1] = sr_en_reg;
      end
      REG_PM_PD_IDLE: reg_rdata[15:0] = pd_idle_reg;
      REG_PM_SR_IDLE: reg_rdata[23:0] = sr_idle_reg;
      REG_PM_STATUS: begin
        reg_rdata = status_value;
        reg_read_only = 1'b1;
      end
      REG_T_PD: begin
        reg_rdata[7:0] = t_pd_reg;
        reg_lockable   = 1'b1;
      end
      REG_T_XP: begin
        reg_rdata[7:0] = t_xp_reg;
        reg_lockable   = 1'b1;
      end
      REG_T_CPDED: begin
        reg_rdata[7:0] = t_cpded_reg;
        reg_lockable   = 1'b1;
      end
      REG_T_CSL: begin
        reg_rdata[7:0] = t_csl_reg;
        reg_lockable   = 1'b1;
      end
      REG_T_XS: begin
        reg_rdata[9:0] = t_xs_reg;
        reg_lockable   = 1'b1;
      end
      REG_T_XS_DLL: begin
        reg_rdata[11:0] = t_xs_dll_reg;
        reg_lockable = 1'b1;
      end
      default: begin
        reg_hit = in_counters;
        if (in_counters) begin
          reg_rdata = count_value[count_index*CNT_W+:CNT_W];
        end
      end
    endcase
  end

  // control, idle times and timing
  always @(posedge clk) begin
    if (!rst_n) begin
      pd_en_reg <= 1'b0;
      sr_en_reg <= 1'b0;
      pd_idle_reg <= RESET_PD_IDLE;
      sr_idle_reg <= RESET_SR_IDLE;
      t_pd_reg <= RESET_T_PD;
      t_xp_reg <= RESET_T_XP;
      t_cpded_reg <= RESET_T_CPDED;
      t_csl_reg <= RESET_T_CSL;
      t_xs_reg <= RESET_T_XS;
      t_xs_dll_reg <= RESET_T_XS_DLL;
    end else if (reg_write) begin
      case (reg_addr)
        REG_PM_CTRL: begin
          pd_en_reg <= reg_wdata[0];
          sr_en_reg <= reg_wdata[1];
        end
        REG_PM_PD_IDLE: pd_idle_reg <= reg_wdata[15:0];
        REG_PM_SR_IDLE: sr_idle_reg <= reg_wdata[23:0];
        REG_T_PD: t_pd_reg <= reg_wdata[7:0];
        REG_T_XP: t_xp_reg <= reg_wdata[7:0];
        REG_T_CPDED: t_cpded_reg <= reg_wdata[7:0];
        REG_T_CSL: t_csl_reg <= reg_wdata[7:0];
        REG_T_XS: t_xs_reg <= reg_wdata[9:0];
        REG_T_XS_DLL: t_xs_dll_reg <= reg_wdata[11:0];
        default: ;
      endcase
    end
  end

  // counter increments, every rank and subchannel summed
  reg [CNT_N*INC_W-1:0] count_add;

  always @(*) begin
    count_add = {CNT_N * INC_W{1'b0}};
    for (i = 0; i < SUBCH; i = i + 1) begin
      count_add[CNT_PD_ENTRIES*INC_W+:INC_W] = count_add[CNT_PD_ENTRIES*INC_W+:INC_W] +
          {{(INC_W - 1) {1'b0}}, ev_pd_entry[i]};
      count_add[CNT_SR_ENTRIES*INC_W+:INC_W] = count_add[CNT_SR_ENTRIES*INC_W+:INC_W] +
          {{(INC_W - 1) {1'b0}}, ev_sr_entry[i]};
      for (g = 0; g < 4; g = g + 1) begin
        count_add[(CNT_OFF_FIRST+g)*INC_W+:INC_W] = count_add[(CNT_OFF_FIRST+g)*INC_W+:INC_W] +
            {{(INC_W - 1) {1'b0}}, ~gate_enable[4*i+g]};
      end
    end
    for (i = 0; i < SUBCH * RANKS; i = i + 1) begin
      count_add[CNT_PD_CYCLES*INC_W+:INC_W] = count_add[CNT_PD_CYCLES*INC_W+:INC_W] +
          {{(INC_W - 1) {1'b0}}, pm_state[2*i+:2] == STATE_PD};
      count_add[CNT_SR_CYCLES*INC_W+:INC_W] = count_add[CNT_SR_CYCLES*INC_W+:INC_W] +
          {{(INC_W - 1) {1'b0}}, pm_state[2*i+:2] == STATE_SR};
    end
  end

  genvar c;
  generate
    for (c = 0; c < CNT_N; c = c + 1) begin : g_counter
      localparam [2:0] INDEX = c;
      reg [CNT_W-1:0] count_reg;
      wire [INC_W-1:0] add = count_add[c*INC_W+:INC_W];
      wire [CNT_W:0] sum = {1'b0, count_reg} + {{(CNT_W - INC_W + 1) {1'b0}}, add};
      wire clear = write_counter && (count_index == INDEX);

      // a clear and events in one cycle leave the count of those events
      always @(posedge clk) begin
        if (!rst_n) begin
          count_reg <= {CNT_W{1'b0}};
        end else if (clear) begin
          count_reg <= {{(CNT_W - INC_W) {1'b0}}, add};
        end else if (sum[CNT_W]) begin
          count_reg <= {CNT_W{1'b1}};
        end else begin
          count_reg <= sum[CNT_W-1:0];
        end
      end

      assign count_value[c*CNT_W+:CNT_W] = count_reg;
    end
  endgenerate

  assign cfg_pd_en = pd_en_reg;
  assign cfg_sr_en = sr_en_reg;
  assign cfg_pd_idle = pd_idle_reg;
  assign cfg_sr_idle = sr_idle_reg;
  // power-down and self-refresh exit times in force in the next cycle
  wire [7:0] t_pd_next = (reg_write && reg_addr == REG_T_PD) ? reg_wdata[7:0] : t_pd_reg;
  wire [7:0] t_xp_next = (reg_write && reg_addr == REG_T_XP) ? reg_wdata[7:0] : t_xp_reg;
  wire [7:0] t_cpded_next = (reg_write && reg_addr == REG_T_CPDED) ? reg_wdata[7:0] : t_cpded_reg;

  assign t_xs_next = (reg_write && reg_addr == REG_T_XS) ? reg_wdata[9:0] : t_xs_reg;

  assign power_exit_next = ((t_pd_next > t_cpded_next) ? {1'b0, t_pd_next} : {1'b0, t_cpded_next}) +
      {1'b0, t_xp_next};

  assign cfg_t_pd = t_pd_reg;
  assign cfg_t_xp = t_xp_reg;
  assign cfg_t_cpded = t_cpded_reg;
  assign cfg_t_csl = t_csl_reg;
  assign cfg_t_xs = t_xs_reg;
  assign cfg_t_xs_dll = t_xs_dll_reg;

endmodule
