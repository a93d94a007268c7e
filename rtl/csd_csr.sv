// Registers: APB4 slave, frame parameter sets, counters, statistics, interrupt
//
// Software registers live in the presetn domain and are copied into the
// parameter set of a frame's parity at the input start of frame, and the two
// sets are reset by rst_n. Unit events are registered, counted per kind over all
// sources in a second stage and added in a third, so an event always lands
// after a clearing write in the same cycle. The measured registers are held in
// the presetn domain too, so they survive rst_n alone. Read data and pslverr
// are registered in the APB setup phase and presented in the access phase.

module csd_csr
  import csd_pkg::*;
#(
    // CTRL map enable exists only in a build with the DRAM map
    parameter bit HAS_MAP = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic pipe_quiesce,
    input logic presetn,
    input logic reg_quiesce,

    // APB4
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    // Protection attributes are accepted and ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    // Frame events and status
    input logic                  in_all_sof_valid,
    input logic     [PSET_W-1:0] in_all_sof_pset,
    input logic     [  TS_W-1:0] in_csr_period,
    input logic                  in_csr_period_valid,
    input logic                  interest_csr_mask_on,
    input csd_evt_t              unit_csr_evt        [EVT_SRC],

    output csd_params_t csr_all_params[PSETS],
    output logic        irq
);

  localparam int unsigned BASE_W = ADDR_W - 12;
  localparam int unsigned POP_W = $clog2(EVT_SRC + 1);
  localparam int unsigned CNT_KINDS = 5;
  localparam int unsigned STAT_KINDS = 7;
  localparam int unsigned ODM_W = TS_W + 8;

  // Error counters, register order
  localparam int unsigned CNT_OVERRUN = 0;
  localparam int unsigned CNT_LINE_ERR = 1;
  localparam int unsigned CNT_LATE_PRIOR = 2;
  localparam int unsigned CNT_LATE_LINE = 3;
  localparam int unsigned CNT_DRAM_ERR = 4;

  // Statistics, register order
  localparam int unsigned STAT_G_SEARCH = 0;
  localparam int unsigned STAT_G_KEEP = 1;
  localparam int unsigned STAT_G_REJECT = 2;
  localparam int unsigned STAT_L_SEARCH = 3;
  localparam int unsigned STAT_L_KEEP = 4;
  localparam int unsigned STAT_L_REJECT = 5;
  localparam int unsigned STAT_TEXTURED = 6;

  // Configuration registers
  typedef struct packed {
    logic                prior_en;
    logic                map_en;
    logic [XW-1:0]       frame_w;
    logic [LINE_W-1:0]   frame_h;
    logic [OFFSET_W-1:0] offset;
    logic [EYEPOS_W-1:0] eye_x;
    logic [EYEPOS_W-1:0] eye_dist;
    logic [D_W-1:0]      dmax;
    logic [ALPHA_W-1:0]  alpha_g;
    logic [ALPHA_W-1:0]  alpha_l;
    logic [MARGIN_W-1:0] margin_g;
    logic [MARGIN_W-1:0] margin_l;
    logic [INT_W-1:0]    tex_thresh;
    logic [CNT_W-1:0]    mask_min;
    logic [CNT_W-1:0]    mask_max;
    logic [DLY_W-1:0]    out_delay;
    logic [BASE_W-1:0]   prior_base0;
    logic [BASE_W-1:0]   prior_base1;
    logic [BASE_W-1:0]   map_base0;
    logic [BASE_W-1:0]   map_base1;
  } cfg_t;

  localparam cfg_t CFG_RESET = '{
      prior_en: 1'b0,
      map_en: 1'b0,
      frame_w: XW'(W_MAX),
      frame_h: LINE_W'(H_MAX),
      offset: '0,
      eye_x: EYE_X_RESET,
      eye_dist: EYE_DIST_RESET,
      dmax: D_W'(D_MAX),
      alpha_g: ALPHA_G_RESET,
      alpha_l: ALPHA_L_RESET,
      margin_g: MARGIN_G_RESET,
      margin_l: MARGIN_L_RESET,
      tex_thresh: TEX_THRESH_RESET,
      mask_min: MASK_MIN_RESET,
      mask_max: '0,
      out_delay: OUT_DELAY_RESET,
      prior_base0: '0,
      prior_base1: '0,
      map_base0: '0,
      map_base1: '0
  };

  function automatic csd_params_t cfg_to_params(input cfg_t cfg);
    return
    '{
        width: cfg.frame_w,
        height: cfg.frame_h,
        offset: cfg.offset,
        eye_x: cfg.eye_x,
        eye_dist: cfg.eye_dist,
        dmax: cfg.dmax,
        alpha_g: cfg.alpha_g,
        alpha_l: cfg.alpha_l,
        margin_g: cfg.margin_g,
        margin_l: cfg.margin_l,
        tex_thresh: cfg.tex_thresh,
        mask_min: cfg.mask_min,
        mask_max: cfg.mask_max,
        out_delay: cfg.out_delay,
        prior_en: cfg.prior_en,
        map_en: cfg.map_en,
        prior_base0: {cfg.prior_base0, 12'h000},
        prior_base1: {cfg.prior_base1, 12'h000},
        map_base0: {cfg.map_base0, 12'h000},
        map_base1: {cfg.map_base1, 12'h000}
    }
    ;
  endfunction

  function automatic logic [31:0] apply_strobes(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [3:0] strobes);
    logic [31:0] merged;
    for (int byte_index = 0; byte_index < 4; byte_index++) begin
      merged[8*byte_index+:8] = strobes[byte_index] ? new_value[8*byte_index+:8]
                                                    : old_value[8*byte_index+:8];
    end
    return merged;
  endfunction

  function automatic logic [CNT_W-1:0] add_saturate(input logic [CNT_W-1:0] count,
                                                    input logic [POP_W-1:0] increment);
    logic [CNT_W:0] sum;
    sum = (CNT_W + 1)'(count) + (CNT_W + 1)'(increment);
    return sum[CNT_W] ? '1 : sum[CNT_W-1:0];
  endfunction

  function automatic logic [STAT_W-1:0] add_saturate_stat(input logic [STAT_W-1:0] count,
                                                          input logic [POP_W-1:0] increment);
    logic [STAT_W:0] sum;
    sum = (STAT_W + 1)'(count) + (STAT_W + 1)'(increment);
    return sum[STAT_W] ? '1 : sum[STAT_W-1:0];
  endfunction

  // APB
  logic                                                     apb_setup;
  logic                                                     apb_write;
  logic        [          31:0]                             rd_value;
  logic                                                     rd_hit;
  logic        [          31:0]                             wr_value;
  logic        [          31:0]                             prdata_q;
  logic                                                     pslverr_q;

  // Software registers
  cfg_t                                                     cfg_q;
  cfg_t                                                     cfg_d;
  logic        [  IRQ_BITS-1:0]                             irq_enable_q;
  logic        [  IRQ_BITS-1:0]                             irq_status_q;
  logic        [  IRQ_BITS-1:0]                             irq_set;
  logic        [  IRQ_BITS-1:0]                             irq_clear;
  logic                                                     irq_q;

  // Events
  csd_evt_t                                                 evt_s1            [EVT_SRC];
  logic                                                     sof_valid_s1;
  logic        [    PSET_W-1:0]                             sof_pset_s1;
  logic        [ CNT_KINDS-1:0][     POP_W-1:0]             cnt_pop;
  logic        [ CNT_KINDS-1:0][     POP_W-1:0]             cnt_pop_s2;
  logic        [     PSETS-1:0][STAT_KINDS-1:0][ POP_W-1:0] stat_pop;
  logic        [     PSETS-1:0][STAT_KINDS-1:0][ POP_W-1:0] stat_pop_s2;
  logic                                                     frame_done_s2;
  logic                                                     map_done_s2;
  logic                                                     sof_valid_s2;
  logic        [    PSET_W-1:0]                             sof_pset_s2;
  logic        [    PSET_W-1:0]                             stat_prev_q;
  logic        [    PSET_W-1:0]                             stat_prev2_q;
  logic        [           1:0]                             stat_seen_q;

  // Counters and statistics
  logic        [ CNT_KINDS-1:0][     CNT_W-1:0]             cnt_q;
  logic        [ CNT_KINDS-1:0]                             cnt_clear;
  logic        [     PSETS-1:0][STAT_KINDS-1:0][STAT_W-1:0] stat_acc_q;
  logic        [STAT_KINDS-1:0][    STAT_W-1:0]             stat_q;

  // Delay limit
  logic        [     ODM_W-1:0]                             width_plus_q;
  logic        [     ODM_W-1:0]                             period_x48_s1;
  logic        [     ODM_W-1:0]                             period_x2_less_s1;
  logic                                                     measured_s1;
  logic        [     ODM_W-1:0]                             delay_limit_s2;
  logic                                                     measured_s2;
  logic        [      TS_W-1:0]                             delay_max_q;
  logic                                                     measured_q;
  logic                                                     delay_over_d;
  logic                                                     delay_over_q;
  logic                                                     delay_over_rise_q;

  // Measured values
  logic        [      TS_W-1:0]                             line_period_q;
  logic                                                     period_load;
  logic                                                     frame_start;
  logic        [      TS_W-1:0]                             frame_count_q;
  logic                                                     mask_known_q;

  // Frame side
  csd_params_t                                              params_q          [  PSETS];
  logic        [    PSET_W-1:0]                             pset_last_q;

  // APB access
  // pready rises one cycle after the register reset ends, so an access that started
  // during the reset still samples its read data after the registers hold their
  // reset values.
  logic                                                     ready_q;

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign pready = ready_q;
  assign apb_setup = psel && !(penable && ready_q);
  assign apb_write = psel && penable && pwrite && ready_q;
  assign wr_value = apply_strobes(rd_value, pwdata, pstrb);

  // Read mux
  always_comb begin
    rd_value = '0;
    rd_hit   = 1'b1;
    case (paddr)
      REG_ID: rd_value = CSD_ID;
      REG_CTRL: rd_value = 32'({cfg_q.map_en, cfg_q.prior_en});
      REG_STATUS: rd_value = 32'({interest_csr_mask_on && mask_known_q, delay_over_q});
      REG_FRAME_W: rd_value = 32'(cfg_q.frame_w);
      REG_FRAME_H: rd_value = 32'(cfg_q.frame_h);
      REG_OFFSET: rd_value = 32'(cfg_q.offset);
      REG_EYE_X: rd_value = 32'(cfg_q.eye_x);
      REG_EYE_DIST: rd_value = 32'(cfg_q.eye_dist);
      REG_DMAX: rd_value = 32'(cfg_q.dmax);
      REG_ALPHA: rd_value = 32'({cfg_q.alpha_l, cfg_q.alpha_g});
      REG_TEX_THRESH: rd_value = 32'(cfg_q.tex_thresh);
      REG_MASK_MIN: rd_value = 32'(cfg_q.mask_min);
      REG_MASK_MAX: rd_value = 32'(cfg_q.mask_max);
      REG_OUT_DELAY: rd_value = 32'(cfg_q.out_delay);
      REG_MARGIN: rd_value = {4'h0, cfg_q.margin_l, 4'h0, cfg_q.margin_g};
      REG_PRIOR_BASE0_LO: rd_value = {cfg_q.prior_base0[19:0], 12'h000};
      REG_PRIOR_BASE0_HI: rd_value = 32'(cfg_q.prior_base0[BASE_W-1:20]);
      REG_PRIOR_BASE1_LO: rd_value = {cfg_q.prior_base1[19:0], 12'h000};
      REG_PRIOR_BASE1_HI: rd_value = 32'(cfg_q.prior_base1[BASE_W-1:20]);
      REG_MAP_BASE0_LO: rd_value = {cfg_q.map_base0[19:0], 12'h000};
      REG_MAP_BASE0_HI: rd_value = 32'(cfg_q.map_base0[BASE_W-1:20]);
      REG_MAP_BASE1_LO: rd_value = {cfg_q.map_base1[19:0], 12'h000};
      REG_MAP_BASE1_HI: rd_value = 32'(cfg_q.map_base1[BASE_W-1:20]);
      REG_LINE_PERIOD: rd_value = line_period_q;
      REG_OUT_DELAY_MAX: rd_value = delay_max_q;
      REG_FRAME_COUNT: rd_value = frame_count_q;
      REG_IRQ_STATUS: rd_value = 32'(irq_status_q);
      REG_IRQ_ENABLE: rd_value = 32'(irq_enable_q);
      REG_CNT_OVERRUN: rd_value = 32'(cnt_q[CNT_OVERRUN]);
      REG_CNT_LINE_ERR: rd_value = 32'(cnt_q[CNT_LINE_ERR]);
      REG_CNT_LATE_PRIOR: rd_value = 32'(cnt_q[CNT_LATE_PRIOR]);
      REG_CNT_LATE_LINE: rd_value = 32'(cnt_q[CNT_LATE_LINE]);
      REG_CNT_DRAM_ERR: rd_value = 32'(cnt_q[CNT_DRAM_ERR]);
      REG_STAT_G_SEARCH: rd_value = 32'(stat_q[STAT_G_SEARCH]);
      REG_STAT_G_KEEP: rd_value = 32'(stat_q[STAT_G_KEEP]);
      REG_STAT_G_REJECT: rd_value = 32'(stat_q[STAT_G_REJECT]);
      REG_STAT_L_SEARCH: rd_value = 32'(stat_q[STAT_L_SEARCH]);
      REG_STAT_L_KEEP: rd_value = 32'(stat_q[STAT_L_KEEP]);
      REG_STAT_L_REJECT: rd_value = 32'(stat_q[STAT_L_REJECT]);
      REG_STAT_TEXTURED: rd_value = 32'(stat_q[STAT_TEXTURED]);
      default: rd_hit = 1'b0;
    endcase
  end

  // Read data and error
  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (apb_setup) begin
      prdata_q  <= (rd_hit && !pwrite) ? rd_value : '0;
      pslverr_q <= !rd_hit;
    end
  end

  assign prdata  = prdata_q;
  assign pslverr = pslverr_q;

  // Register writes
  always_comb begin
    cfg_d = cfg_q;
    if (apb_write) begin
      case (paddr)
        REG_CTRL: begin
          cfg_d.prior_en = wr_value[0];
          cfg_d.map_en   = HAS_MAP && wr_value[1];
        end
        REG_FRAME_W: cfg_d.frame_w = wr_value[XW-1:0];
        REG_FRAME_H: cfg_d.frame_h = wr_value[LINE_W-1:0];
        REG_OFFSET: cfg_d.offset = wr_value[OFFSET_W-1:0];
        REG_EYE_X: cfg_d.eye_x = wr_value[EYEPOS_W-1:0];
        REG_EYE_DIST: cfg_d.eye_dist = wr_value[EYEPOS_W-1:0];
        REG_DMAX: cfg_d.dmax = wr_value[D_W-1:0];
        REG_ALPHA: begin
          cfg_d.alpha_g = wr_value[ALPHA_W-1:0];
          cfg_d.alpha_l = wr_value[2*ALPHA_W-1:ALPHA_W];
        end
        REG_TEX_THRESH: cfg_d.tex_thresh = wr_value[INT_W-1:0];
        REG_MASK_MIN: cfg_d.mask_min = wr_value[CNT_W-1:0];
        REG_MASK_MAX: cfg_d.mask_max = wr_value[CNT_W-1:0];
        REG_OUT_DELAY: cfg_d.out_delay = wr_value[DLY_W-1:0];
        REG_MARGIN: begin
          cfg_d.margin_g = wr_value[MARGIN_W-1:0];
          cfg_d.margin_l = wr_value[16+MARGIN_W-1:16];
        end
        REG_PRIOR_BASE0_LO: cfg_d.prior_base0[19:0] = wr_value[31:12];
        REG_PRIOR_BASE0_HI: cfg_d.prior_base0[BASE_W-1:20] = wr_value[BASE_W-21:0];
        REG_PRIOR_BASE1_LO: cfg_d.prior_base1[19:0] = wr_value[31:12];
        REG_PRIOR_BASE1_HI: cfg_d.prior_base1[BASE_W-1:20] = wr_value[BASE_W-21:0];
        REG_MAP_BASE0_LO: cfg_d.map_base0[19:0] = wr_value[31:12];
        REG_MAP_BASE0_HI: cfg_d.map_base0[BASE_W-1:20] = wr_value[BASE_W-21:0];
        REG_MAP_BASE1_LO: cfg_d.map_base1[19:0] = wr_value[31:12];
        REG_MAP_BASE1_HI: cfg_d.map_base1[BASE_W-1:20] = wr_value[BASE_W-21:0];
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      cfg_q <= CFG_RESET;
      irq_enable_q <= '0;
    end else if (apb_write) begin
      cfg_q <= cfg_d;
      if (paddr == REG_IRQ_ENABLE) begin
        irq_enable_q <= wr_value[IRQ_BITS-1:0];
      end
    end
  end

  // Unit events, blocked in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int source = 0; source < EVT_SRC; source++) begin
        evt_s1[source] <= '0;
      end
      sof_valid_s1 <= 1'b0;
      sof_pset_s1  <= '0;
    end else begin
      for (int source = 0; source < EVT_SRC; source++) begin
        evt_s1[source] <= pipe_quiesce ? '0 : unit_csr_evt[source];
      end
      sof_valid_s1 <= in_all_sof_valid && !pipe_quiesce;
      sof_pset_s1  <= in_all_sof_pset;
    end
  end

  // Counts per kind over all sources
  always_comb begin
    cnt_pop  = '0;
    stat_pop = '0;
    for (int source = 0; source < EVT_SRC; source++) begin
      cnt_pop[CNT_OVERRUN] += POP_W'(evt_s1[source].overrun);
      cnt_pop[CNT_LINE_ERR] += POP_W'(evt_s1[source].line_err);
      cnt_pop[CNT_LATE_PRIOR] += POP_W'(evt_s1[source].late_prior);
      cnt_pop[CNT_LATE_LINE] += POP_W'(evt_s1[source].late_line);
      cnt_pop[CNT_DRAM_ERR] += POP_W'(evt_s1[source].dram_err);
      stat_pop[evt_s1[source].pset][STAT_G_SEARCH] += POP_W'(evt_s1[source].g_search);
      stat_pop[evt_s1[source].pset][STAT_G_KEEP] += POP_W'(evt_s1[source].g_keep);
      stat_pop[evt_s1[source].pset][STAT_G_REJECT] += POP_W'(evt_s1[source].g_reject);
      stat_pop[evt_s1[source].pset][STAT_L_SEARCH] += POP_W'(evt_s1[source].l_search);
      stat_pop[evt_s1[source].pset][STAT_L_KEEP] += POP_W'(evt_s1[source].l_keep);
      stat_pop[evt_s1[source].pset][STAT_L_REJECT] += POP_W'(evt_s1[source].l_reject);
      stat_pop[evt_s1[source].pset][STAT_TEXTURED] += POP_W'(evt_s1[source].textured);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_pop_s2 <= '0;
      stat_pop_s2 <= '0;
      frame_done_s2 <= 1'b0;
      map_done_s2 <= 1'b0;
      sof_valid_s2 <= 1'b0;
      sof_pset_s2 <= '0;
    end else begin
      cnt_pop_s2 <= cnt_pop;
      stat_pop_s2 <= stat_pop;
      frame_done_s2 <= 1'b0;
      map_done_s2 <= 1'b0;
      for (int source = 0; source < EVT_SRC; source++) begin
        if (evt_s1[source].frame_done) begin
          frame_done_s2 <= 1'b1;
        end
        if (evt_s1[source].map_done) begin
          map_done_s2 <= 1'b1;
        end
      end
      sof_valid_s2 <= sof_valid_s1;
      sof_pset_s2  <= sof_pset_s1;
    end
  end

  // Error counters
  // An event in the cycle of a clearing write survives it.
  for (genvar kind = 0; kind < CNT_KINDS; kind++) begin : g_cnt
    assign cnt_clear[kind] = apb_write && (paddr == REG_CNT_OVERRUN + 12'(4 * kind));

    always_ff @(posedge clk or negedge presetn) begin
      if (!presetn) begin
        cnt_q[kind] <= '0;
      end else if (cnt_clear[kind]) begin
        cnt_q[kind] <= CNT_W'(cnt_pop_s2[kind]);
      end else if (cnt_pop_s2[kind] != '0) begin
        cnt_q[kind] <= add_saturate(cnt_q[kind], cnt_pop_s2[kind]);
      end
    end
  end

  // Statistics
  // Each frame counts in the accumulator of its parameter set slot, which is
  // cleared when a new frame takes the slot. Frame n is latched at the start of
  // frame n + 2. The accumulators are cleared with the pipeline, whose frames are
  // lost.
  for (genvar slot = 0; slot < PSETS; slot++) begin : g_stat_slot
    for (genvar kind = 0; kind < STAT_KINDS; kind++) begin : g_stat_kind
      logic take;

      assign take = sof_valid_s2 && (sof_pset_s2 == PSET_W'(slot));

      always_ff @(posedge clk or negedge presetn) begin
        if (!presetn) begin
          stat_acc_q[slot][kind] <= '0;
        end else if (pipe_quiesce || take) begin
          stat_acc_q[slot][kind] <= '0;
        end else if (stat_pop_s2[slot][kind] != '0) begin
          stat_acc_q[slot][kind] <=
              add_saturate_stat(stat_acc_q[slot][kind], stat_pop_s2[slot][kind]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_prev_q  <= '0;
      stat_prev2_q <= '0;
      stat_seen_q  <= '0;
    end else if (sof_valid_s2) begin
      stat_prev_q  <= sof_pset_s2;
      stat_prev2_q <= stat_prev_q;
      stat_seen_q  <= {stat_seen_q[0], 1'b1};
    end
  end

  for (genvar kind = 0; kind < STAT_KINDS; kind++) begin : g_stat
    always_ff @(posedge clk or negedge presetn) begin
      if (!presetn) begin
        stat_q[kind] <= '0;
      end else if (sof_valid_s2 && !pipe_quiesce) begin
        stat_q[kind] <= stat_seen_q[1] ?
            add_saturate_stat(stat_acc_q[stat_prev2_q][kind], stat_pop_s2[stat_prev2_q][kind]) : '0;
      end
    end
  end

  // Line period
  // A new period is taken only while the pipeline is out of reset and not
  // quiescing, so rst_n leaves the last measurement in place.
  assign period_load = in_csr_period_valid && !pipe_quiesce;

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      line_period_q <= '0;
    end else if (period_load) begin
      line_period_q <= in_csr_period;
    end
  end

  // Delay limit 50 P - W - 64, as 48 P + (2 P - (W + 64))
  assign delay_over_d = measured_q && (TS_W'(cfg_q.out_delay) > delay_max_q);

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      width_plus_q <= '0;
      period_x48_s1 <= '0;
      period_x2_less_s1 <= '0;
      measured_s1 <= 1'b0;
      delay_limit_s2 <= '0;
      measured_s2 <= 1'b0;
      delay_max_q <= '0;
      measured_q <= 1'b0;
      delay_over_q <= 1'b0;
      delay_over_rise_q <= 1'b0;
    end else begin
      width_plus_q <= ODM_W'(cfg_q.frame_w) + ODM_W'(64);
      period_x48_s1 <= (ODM_W'(line_period_q) << 5) + (ODM_W'(line_period_q) << 4);
      period_x2_less_s1 <= (ODM_W'(line_period_q) << 1) - width_plus_q;
      measured_s1 <= (line_period_q != '0);
      delay_limit_s2 <= period_x48_s1 + period_x2_less_s1;
      measured_s2 <= measured_s1;
      if (!measured_s2 || delay_limit_s2[ODM_W-1]) begin
        delay_max_q <= '0;
      end else if (delay_limit_s2[ODM_W-2:TS_W] != '0) begin
        delay_max_q <= '1;
      end else begin
        delay_max_q <= delay_limit_s2[TS_W-1:0];
      end
      measured_q <= measured_s2;
      delay_over_q <= delay_over_d;
      delay_over_rise_q <= delay_over_d && !delay_over_q;
    end
  end

  // Interrupt, event over clear
  assign irq_set[IRQ_FRAME_DONE] = frame_done_s2;
  assign irq_set[IRQ_ERROR] = (cnt_pop_s2 != '0);
  assign irq_set[IRQ_MAP_DONE] = map_done_s2;
  assign irq_set[IRQ_DELAY_OVER] = delay_over_rise_q;
  assign irq_clear = (apb_write && (paddr == REG_IRQ_STATUS) && pstrb[0])
                   ? pwdata[IRQ_BITS-1:0] : '0;

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      irq_status_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Parameter sets
  // A copy while the registers are in reset repeats the previous frame's set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      params_q <= '{default: cfg_to_params(CFG_RESET)};
      pset_last_q <= '0;
    end else if (in_all_sof_valid && !pipe_quiesce) begin
      params_q[in_all_sof_pset] <= reg_quiesce ? params_q[pset_last_q] : cfg_to_params(cfg_q);
      pset_last_q <= in_all_sof_pset;
    end
  end

  assign csr_all_params = params_q;

  // Input frames since rst_n or presetn
  // The count sits in the presetn domain and restarts on pipe_quiesce, which
  // covers the whole of a pipeline reset. STATUS bit 1 stays 0 after presetn
  // until a frame starts, because csd_interest keeps its mask through presetn.
  assign frame_start = in_all_sof_valid && !pipe_quiesce;

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      frame_count_q <= '0;
    end else if (pipe_quiesce) begin
      frame_count_q <= '0;
    end else if (frame_start) begin
      frame_count_q <= frame_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge presetn) begin
    if (!presetn) begin
      mask_known_q <= 1'b0;
    end else if (frame_start) begin
      mask_known_q <= 1'b1;
    end
  end

endmodule
