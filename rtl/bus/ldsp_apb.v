// APB register slave for run control, boot address, error log and counters.
module ldsp_apb (
    input                  clk,
    input                  rst_n,
    // APB SLAVE
    input                  psel,
    input                  penable,
    input                  pwrite,
    input      [     11:0] paddr,
    input      [     31:0] pwdata,
    output reg [     31:0] prdata,
    output                 pready,
    output reg             pslverr,
    // STATUS SOURCES
    input      [      7:0] sync_irq,
    input      [     14:0] cm_pc,
    input                  cm_halted,
    input                  cm_fatal,
    input                  cm_in_entry,
    input                  ec_err_irq,
    input      [     31:0] ec_elog_info,
    input      [     31:0] ec_elog_addr,
    input      [     31:0] ec_elog_pc,
    input      [     31:0] ec_trec_info,
    input      [     31:0] ec_trec_addr,
    input      [     31:0] ec_trec_pc,
    input      [10*32-1:0] ec_errcnt,
    input      [     31:0] ec_cycles,
    input      [     31:0] ec_bundles,
    input      [     31:0] ec_macbusy,
    input      [     31:0] ec_stalls,
    input      [     31:0] ec_replays,
    input      [     31:0] scr_ctrl,
    input      [     31:0] scr_stat,
    input      [     31:0] scr_pass,
    input                  ij_armed,
    input      [      3:0] ij_array,
    input      [     15:0] ij_index,
    input      [     71:0] ij_mask,
    // CONTROL OUTPUTS
    output reg             apb_run_req,
    output reg             apb_halt_req,
    output     [     14:0] apb_boot,
    output     [      2:0] apb_elog_clr,
    output     [     15:0] apb_cnt_clr,
    // REGISTER WRITES, flops that are high in the access phase of the write
    output reg             apb_scr_ctrl_we,
    output reg             apb_scr_pass_we,
    output reg             apb_inj_array_we,
    output reg             apb_inj_index_we,
    output reg             apb_inj_mask0_we,
    output reg             apb_inj_mask1_we,
    output reg             apb_inj_arm_we
);

  `include "ldsp_params.vh"

  localparam integer CNT_CYCLES = 10;
  localparam integer CNT_BUNDLES = 11;
  localparam integer CNT_MACBUSY = 12;
  localparam integer CNT_STALLS = 13;
  localparam integer CNT_REPLAYS = 14;

  // READY
  // PREADY leaves a flop that reset clears, so a transfer waits in its access
  // phase until the first edge after the release and is then served normally.
  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ready_q <= 1'b0;
    else ready_q <= 1'b1;
  end

  assign pready = ready_q;

  wire setup = psel & ~penable;
  wire waiting = psel & penable & ~ready_q;
  wire write_decode = (setup | waiting) & pwrite;

  // ADDRESS DECODE
  wire [11:0] errcnt_offset = paddr - LDSP_APB_ERRCNT0;
  wire is_errcnt = (paddr >= LDSP_APB_ERRCNT0) && (errcnt_offset < 12'd40) && (paddr[1:0] == 2'b00);
  wire [3:0] errcnt_index = errcnt_offset[5:2];

  // READ MUX
  reg [31:0] read_data;
  reg read_ok;
  reg write_ok;
  reg [12:0] boot_q;  // boot PC bits 14:2

  always @(*) begin
    read_data = 32'd0;
    read_ok   = 1'b1;
    write_ok  = 1'b0;
    case (paddr)
      LDSP_APB_ID: read_data = LDSP_ID_VALUE;
      LDSP_APB_CTRL: write_ok = 1'b1;
      LDSP_APB_STATUS: read_data = {28'd0, cm_in_entry, ec_err_irq, cm_fatal, cm_halted};
      LDSP_APB_BOOT: begin
        read_data = {17'd0, boot_q, 2'b00};
        write_ok  = 1'b1;
      end
      LDSP_APB_PC: read_data = {17'd0, cm_pc};
      LDSP_APB_IRQ: read_data = {24'd0, sync_irq};
      LDSP_APB_ELOG_INFO: read_data = ec_elog_info;
      LDSP_APB_ELOG_ADDR: read_data = ec_elog_addr;
      LDSP_APB_ELOG_PC: read_data = ec_elog_pc;
      LDSP_APB_ELOG_CLR: write_ok = 1'b1;
      LDSP_APB_TREC_INFO: read_data = ec_trec_info;
      LDSP_APB_TREC_ADDR: read_data = ec_trec_addr;
      LDSP_APB_TREC_PC: read_data = ec_trec_pc;
      LDSP_APB_CYCLES: begin
        read_data = ec_cycles;
        write_ok  = 1'b1;
      end
      LDSP_APB_BUNDLES: begin
        read_data = ec_bundles;
        write_ok  = 1'b1;
      end
      LDSP_APB_MACBUSY: begin
        read_data = ec_macbusy;
        write_ok  = 1'b1;
      end
      LDSP_APB_STALLS: begin
        read_data = ec_stalls;
        write_ok  = 1'b1;
      end
      LDSP_APB_REPLAYS: begin
        read_data = ec_replays;
        write_ok  = 1'b1;
      end
      LDSP_APB_SCRUB_CTRL: begin
        read_data = scr_ctrl;
        write_ok  = 1'b1;
      end
      LDSP_APB_SCRUB_STAT: read_data = scr_stat;
      LDSP_APB_SCRUB_PASS: begin
        read_data = scr_pass;
        write_ok  = 1'b1;
      end
      LDSP_APB_INJ_ARRAY: begin
        read_data = {16'd0, ij_mask[71:64], 4'd0, ij_array};
        write_ok  = 1'b1;
      end
      LDSP_APB_INJ_INDEX: begin
        read_data = {16'd0, ij_index};
        write_ok  = 1'b1;
      end
      LDSP_APB_INJ_MASK0: begin
        read_data = ij_mask[31:0];
        write_ok  = 1'b1;
      end
      LDSP_APB_INJ_MASK1: begin
        read_data = ij_mask[63:32];
        write_ok  = 1'b1;
      end
      LDSP_APB_INJ_ARM: begin
        read_data = {31'd0, ij_armed};
        write_ok  = 1'b1;
      end
      default: begin
        if (is_errcnt) begin
          read_data = ec_errcnt[32*errcnt_index+:32];
          write_ok  = 1'b1;
        end else begin
          read_ok = 1'b0;
        end
      end
    endcase
  end

  // RESPONSE
  // Read data and the error flag are captured in the setup phase, so both are
  // registered when the access phase samples them. A transfer that waited out
  // the reset captures them at the edge that raises PREADY.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prdata  <= 32'd0;
      pslverr <= 1'b0;
    end else if (setup || waiting) begin
      prdata  <= (pwrite || !read_ok) ? 32'd0 : read_data;
      pslverr <= pwrite ? ~write_ok : ~read_ok;
    end
  end

  // WRITE DECODE
  // The APB inputs arrive too late to be decoded in the cycle of the write, so
  // each target is decoded into its own flop in the setup phase, or in an
  // access phase that waits out the reset, and that flop alone is the write in
  // the access phase that follows. Note that these flops share the reset of
  // ready_q, which is low for one cycle only, so none is ever high while
  // PREADY is low.
  reg ctrl_we_q;
  reg boot_we_q;
  reg [2:0] elog_clr_q;
  reg [15:0] cnt_clr_we_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_we_q        <= 1'b0;
      boot_we_q        <= 1'b0;
      elog_clr_q       <= 3'd0;
      cnt_clr_we_q     <= 16'd0;
      apb_scr_ctrl_we  <= 1'b0;
      apb_scr_pass_we  <= 1'b0;
      apb_inj_array_we <= 1'b0;
      apb_inj_index_we <= 1'b0;
      apb_inj_mask0_we <= 1'b0;
      apb_inj_mask1_we <= 1'b0;
      apb_inj_arm_we   <= 1'b0;
    end else begin
      ctrl_we_q <= write_decode && paddr == LDSP_APB_CTRL;
      boot_we_q <= write_decode && paddr == LDSP_APB_BOOT;
      elog_clr_q <= (write_decode && paddr == LDSP_APB_ELOG_CLR) ? pwdata[2:0] : 3'd0;
      cnt_clr_we_q <= 16'd0;
      if (write_decode) begin
        if (is_errcnt) cnt_clr_we_q[errcnt_index] <= 1'b1;
        cnt_clr_we_q[CNT_CYCLES]  <= (paddr == LDSP_APB_CYCLES);
        cnt_clr_we_q[CNT_BUNDLES] <= (paddr == LDSP_APB_BUNDLES);
        cnt_clr_we_q[CNT_MACBUSY] <= (paddr == LDSP_APB_MACBUSY);
        cnt_clr_we_q[CNT_STALLS]  <= (paddr == LDSP_APB_STALLS);
        cnt_clr_we_q[CNT_REPLAYS] <= (paddr == LDSP_APB_REPLAYS);
      end
      apb_scr_ctrl_we  <= write_decode && paddr == LDSP_APB_SCRUB_CTRL;
      apb_scr_pass_we  <= write_decode && paddr == LDSP_APB_SCRUB_PASS;
      apb_inj_array_we <= write_decode && paddr == LDSP_APB_INJ_ARRAY;
      apb_inj_index_we <= write_decode && paddr == LDSP_APB_INJ_INDEX;
      apb_inj_mask0_we <= write_decode && paddr == LDSP_APB_INJ_MASK0;
      apb_inj_mask1_we <= write_decode && paddr == LDSP_APB_INJ_MASK1;
      apb_inj_arm_we   <= write_decode && paddr == LDSP_APB_INJ_ARM;
    end
  end

  // BOOT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) boot_q <= 13'd0;
    else if (boot_we_q) boot_q <= pwdata[14:2];
  end

  assign apb_boot = {boot_q, 2'b00};

  // verilator lint_off UNUSEDSIGNAL
  wire unused_apb = &{1'b0, pwdata[31:15]};  // wider fields are written in their own units
  // verilator lint_on UNUSEDSIGNAL

  // LOG AND COUNTER CLEARS
  // These act at the edge that ends the access phase, so a read in the next
  // transfer already sees the cleared register.
  assign apb_elog_clr = elog_clr_q;
  assign apb_cnt_clr  = cnt_clr_we_q;

  // RUN AND HALT PULSES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_run_req  <= 1'b0;
      apb_halt_req <= 1'b0;
    end else begin
      apb_run_req  <= ctrl_we_q && pwdata[0];
      apb_halt_req <= ctrl_we_q && pwdata[1];
    end
  end

endmodule
