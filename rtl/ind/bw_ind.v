// Indicative scheduler

`include "bw_defs.vh"

module bw_ind #(
    parameter integer NUM_INSTRUMENTS = 128
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [     `BW_TIME_W-1:0] time_of_day,
    input  wire [NUM_INSTRUMENTS-1:0] instr_open,
    input  wire                       ind_cfg_valid,
    input  wire [    `BW_INSTR_W-1:0] ind_cfg_instrument,
    input  wire [ `BW_INTERVAL_W-1:0] ind_cfg_interval,
    input  wire                       ref_valid,
    input  wire [    `BW_INSTR_W-1:0] ref_instrument,
    input  wire [    `BW_PRICE_W-1:0] ref_price,
    input  wire                       commit_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the code and instrument of a notice matter here
    input  wire [   `BW_COMMIT_W-1:0] commit_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [    `BW_INSTR_W-1:0] ver_instrument,
    input  wire [ `BW_BOOK_VER_W-1:0] ver_version,
    input  wire [    `BW_EPOCH_W-1:0] ver_epoch,
    output wire                       job_valid,
    input  wire                       job_ready,
    output wire [    `BW_INSTR_W-1:0] job_instrument,
    input  wire                       res_valid,
    input  wire                       res_abandoned,
    /* verilator lint_off UNUSEDSIGNAL */
    // The scheduler knows which instrument it sent
    input  wire [    `BW_INSTR_W-1:0] res_instrument,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`BW_IND_FLAGS_W-1:0] res_flags,
    input  wire [    `BW_PRICE_W-1:0] res_price,
    input  wire [      `BW_SUM_W-1:0] res_volume,
    input  wire [      `BW_SUM_W-1:0] res_imbalance,
    output wire                       m_op_valid,
    input  wire                       m_op_ready,
    output wire [       `BW_OP_W-1:0] m_op_data,
    input  wire                       ind_sync,
    input  wire                       sync_req,
    input  wire                       ver_keep,
    input  wire                       ind_published,
    /* verilator lint_off UNUSEDSIGNAL */
    // Checked against the job by the bound checker
    input  wire [    `BW_INSTR_W-1:0] ind_published_instrument,
    input  wire [    `BW_INSTR_W-1:0] ind_dropped_instrument,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       ind_dropped,
    output wire                       ind_published_pulse,
    output wire                       ind_abandoned_pulse
);

  localparam integer N = NUM_INSTRUMENTS;
  localparam integer INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam integer TIME_W = `BW_TIME_W;
  localparam integer HALF_T = TIME_W / 2;
  localparam integer SUM_W = `BW_SUM_W;
  localparam integer FLAGS_W = `BW_IND_FLAGS_W;
  localparam integer FIG_W = `BW_PRICE_W + 2 * SUM_W + FLAGS_W;
  localparam integer SWEEP_STAGES = 4;
  localparam integer LAST = N - 1;
  localparam [INDEX_W-1:0] LAST_INDEX = LAST[INDEX_W-1:0];
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_SYNC = 3'd1;
  localparam [2:0] PHASE_SCAN = 3'd2;
  localparam [2:0] PHASE_READ = 3'd3;
  localparam [2:0] PHASE_COMPARE = 3'd4;
  localparam [2:0] PHASE_ISSUE = 3'd5;
  localparam [2:0] PHASE_WAIT = 3'd6;

  function [N-1:0] onehot;
    input [INDEX_W-1:0] index;
    begin
      onehot = {{(N - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  // Lowest set bit at or above a pointer, else the lowest set bit
  function [INDEX_W:0] rotate_pick;
    input [N-1:0] vector;
    input [INDEX_W-1:0] pointer;
    integer bit_index;
    reg found_high;
    reg found_low;
    reg [INDEX_W-1:0] high_index;
    reg [INDEX_W-1:0] low_index;
    begin
      found_high = 1'b0;
      found_low  = 1'b0;
      high_index = {INDEX_W{1'b0}};
      low_index  = {INDEX_W{1'b0}};
      for (bit_index = N - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (vector[bit_index]) begin
          found_low = 1'b1;
          low_index = bit_index[INDEX_W-1:0];
          if (bit_index[INDEX_W-1:0] >= pointer) begin
            found_high = 1'b1;
            high_index = bit_index[INDEX_W-1:0];
          end
        end
      end
      rotate_pick = {found_low, found_high ? high_index : low_index};
    end
  endfunction

  // Per-instrument flags
  reg [TIME_W-1:0] time_of_day_reg;
  reg [N-1:0] fresh_reg;
  reg [N-1:0] changed_reg;
  reg [N-1:0] time_ok_reg;
  reg [N-1:0] known_reg;
  reg [N-1:0] published_reg;
  reg [N-1:0] configured_reg;
  reg [N-1:0] scanned_reg;
  reg [N-1:0] in_phase_reg;

  // Rotation
  reg [N-1:0] due_reg;
  reg [INDEX_W-1:0] rotate_reg;
  reg choice_valid_reg;
  reg [INDEX_W-1:0] choice_reg;

  // Job in progress
  reg [2:0] phase_reg;
  reg [INDEX_W-1:0] job_reg;
  reg started_reg;
  reg sync_owed_reg;
  reg sync_ask_reg;
  reg dropped_reg;
  reg [`BW_BOOK_VER_W-1:0] start_version_reg;
  reg [`BW_EPOCH_W-1:0] start_epoch_reg;
  reg [FIG_W-1:0] figures_reg;
  reg published_pulse_reg;
  reg abandoned_pulse_reg;

  // Version and time sweep
  reg [INDEX_W-1:0] sweep_reg;
  reg [SWEEP_STAGES-1:0] sweep_valid_reg;
  reg [INDEX_W-1:0] sweep_index_reg[0:SWEEP_STAGES-1];
  reg sweep_changed_reg[1:SWEEP_STAGES-1];
  reg [HALF_T:0] sweep_lo_reg;
  reg [HALF_T-1:0] sweep_time_hi_reg;
  reg [TIME_W-1:0] sweep_next_reg;
  reg sweep_hi_gt_reg;
  reg sweep_hi_eq_reg;
  reg sweep_lo_ge_reg;

  wire [`BW_BOOK_VER_W-1:0] scanned_rdata;
  wire [TIME_W-1:0] time_rdata;
  wire [`BW_INTERVAL_W-1:0] interval_rdata;
  wire [FIG_W-1:0] figures_rdata;
  wire [`BW_PRICE_W-1:0] ref_rdata;

  // Phase entries seen on the notice bus. A state notice of call or extension enters the phase
  // only when the instrument was outside it; a random end's draw repeats the current phase.
  wire [`BW_OP_CODE] notice_code = commit_data[`BW_COMMIT_CODE];
  wire [`BW_INSTR_W-1:0] notice_instr = commit_data[`BW_COMMIT_INSTR];
  wire [`BW_PHASE_W-1:0] notice_phase = commit_data[`BW_COMMIT_PHASE];
  wire notice_open_phase = (notice_phase == `BW_PHASE_CALL) || (notice_phase == `BW_PHASE_EXTENSION);
  wire notice_state = commit_valid && (notice_code == `BW_OP_STATE);
  wire notice_uncross = commit_valid && (notice_code == `BW_OP_UNCROSS);
  wire [N-1:0] notice_mask = onehot(notice_instr[INDEX_W-1:0]);
  wire [N-1:0] entry_mask = (notice_state && notice_open_phase) ? (notice_mask & ~in_phase_reg) : {N{1'b0}};
  wire [N-1:0] leave_mask = ((notice_state && !notice_open_phase) || notice_uncross) ? notice_mask : {N{1'b0}};

  // Offer the chosen instrument while it is still due
  wire [N-1:0] due = instr_open & (changed_reg | fresh_reg) & time_ok_reg;
  wire choice_due = due[choice_reg];
  assign job_valid = (phase_reg == PHASE_IDLE) && !sync_owed_reg && !sync_ask_reg && choice_valid_reg && choice_due;
  wire job_fire = job_valid && job_ready;

  wire [INDEX_W:0] rotate_next = rotate_pick(due_reg, rotate_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      due_reg          <= {N{1'b0}};
      rotate_reg       <= {INDEX_W{1'b0}};
      choice_valid_reg <= 1'b0;
      choice_reg       <= {INDEX_W{1'b0}};
    end else begin
      due_reg          <= due;
      choice_valid_reg <= rotate_next[INDEX_W];
      choice_reg       <= rotate_next[INDEX_W-1:0];
      if (job_fire) rotate_reg <= (choice_reg == LAST_INDEX) ? {INDEX_W{1'b0}} : choice_reg + 1'b1;
    end
  end

  // Events that rewrite an instrument's sweep inputs
  wire finish = (phase_reg == PHASE_SCAN) && res_valid && !res_abandoned;
  wire abandoned = ((phase_reg == PHASE_SYNC) || (phase_reg == PHASE_SCAN)) && res_valid && res_abandoned;
  wire publish = (phase_reg == PHASE_WAIT) && ind_published;
  wire [N-1:0] finish_mask = finish ? onehot(job_reg) : {N{1'b0}};
  wire [N-1:0] publish_mask = publish ? onehot(job_reg) : {N{1'b0}};
  wire [N-1:0] drop_mask = ((phase_reg == PHASE_WAIT) && ind_dropped) ? onehot(job_reg) : {N{1'b0}};
  wire [N-1:0] cfg_mask = ind_cfg_valid ? onehot(ind_cfg_instrument[INDEX_W-1:0]) : {N{1'b0}};
  wire [N-1:0] kill_mask = finish_mask | publish_mask | cfg_mask;

  // Sweep every instrument's version and publication time, one per cycle, except while a job waits
  // for a sync point, when the port reads the job's instrument
  wire ver_hold = (phase_reg == PHASE_SYNC) || ((phase_reg == PHASE_SCAN) && (!started_reg || ver_keep));
  wire sweep_go = !ver_hold;
  wire scan_start = (phase_reg == PHASE_SCAN) && ind_sync && !started_reg;
  assign ver_instrument = {{(`BW_INSTR_W - INDEX_W) {1'b0}}, ver_hold ? job_reg : sweep_reg};

  // Send a sync op for the job's start, and another whenever the scan unit asks for one; a request
  // is held until the arbiter takes it, even when the job ends meanwhile
  wire sync_send = (phase_reg == PHASE_SYNC) || sync_ask_reg;

  bw_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (`BW_BOOK_VER_W),
      .ADDR_W(INDEX_W)
  ) u_scanned (
      .clk    (clk),
      .rd_en  (sweep_go),
      .rd_addr(sweep_reg),
      .rd_data(scanned_rdata),
      .wr_en  (finish),
      .wr_addr(job_reg),
      .wr_data(start_version_reg)
  );

  bw_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (TIME_W),
      .ADDR_W(INDEX_W)
  ) u_time (
      .clk    (clk),
      .rd_en  (sweep_go),
      .rd_addr(sweep_reg),
      .rd_data(time_rdata),
      .wr_en  (publish),
      .wr_addr(job_reg),
      .wr_data(time_of_day)
  );

  bw_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (`BW_INTERVAL_W),
      .ADDR_W(INDEX_W)
  ) u_interval (
      .clk    (clk),
      .rd_en  (sweep_go),
      .rd_addr(sweep_reg),
      .rd_data(interval_rdata),
      .wr_en  (ind_cfg_valid),
      .wr_addr(ind_cfg_instrument[INDEX_W-1:0]),
      .wr_data(ind_cfg_interval)
  );

  integer stage;
  wire [INDEX_W-1:0] s1_index = sweep_index_reg[0];
  wire [`BW_INTERVAL_W-1:0] s1_interval = configured_reg[s1_index] ? interval_rdata : {`BW_INTERVAL_W{1'b0}};
  // An instrument that has not published since reset counts its last publication as time 0
  wire [TIME_W-1:0] s1_time = published_reg[s1_index] ? time_rdata : {TIME_W{1'b0}};
  wire [HALF_T:0] s1_lo = {1'b0, s1_time[HALF_T-1:0]} + {{(HALF_T + 1 - `BW_INTERVAL_W) {1'b0}}, s1_interval};

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg       <= {INDEX_W{1'b0}};
      sweep_valid_reg <= {SWEEP_STAGES{1'b0}};
    end else begin
      if (sweep_go) sweep_reg <= (sweep_reg == LAST_INDEX) ? {INDEX_W{1'b0}} : sweep_reg + 1'b1;
      sweep_valid_reg[0] <= sweep_go && !kill_mask[sweep_reg];
      for (stage = 1; stage < SWEEP_STAGES; stage = stage + 1)
      sweep_valid_reg[stage] <= sweep_valid_reg[stage-1] && !kill_mask[sweep_index_reg[stage-1]];
    end
  end

  always @(posedge clk) begin
    sweep_index_reg[0] <= sweep_reg;
    for (stage = 1; stage < SWEEP_STAGES; stage = stage + 1)
    sweep_index_reg[stage] <= sweep_index_reg[stage-1];

    // Compare the version and add the interval's low half
    sweep_changed_reg[1] <= scanned_reg[s1_index] && (ver_version != scanned_rdata);
    sweep_lo_reg <= s1_lo;
    sweep_time_hi_reg <= s1_time[TIME_W-1:HALF_T];

    // Finish the sum
    sweep_changed_reg[2] <= sweep_changed_reg[1];
    sweep_next_reg <= {
      sweep_time_hi_reg + {{(HALF_T - 1) {1'b0}}, sweep_lo_reg[HALF_T]}, sweep_lo_reg[HALF_T-1:0]
    };

    // Compare with the time of day by halves
    sweep_changed_reg[3] <= sweep_changed_reg[2];
    sweep_hi_gt_reg <= time_of_day_reg[TIME_W-1:HALF_T] > sweep_next_reg[TIME_W-1:HALF_T];
    sweep_hi_eq_reg <= time_of_day_reg[TIME_W-1:HALF_T] == sweep_next_reg[TIME_W-1:HALF_T];
    sweep_lo_ge_reg <= time_of_day_reg[HALF_T-1:0] >= sweep_next_reg[HALF_T-1:0];
  end

  // Sample time of day for the interval compare
  // The compare starts from this register rather than the port, to keep the port's
  // long input net off it. A late compare only makes an instrument due later, while
  // the publication time is still written from the port.
  always @(posedge clk) begin
    if (!rst_n) time_of_day_reg <= {TIME_W{1'b0}};
    else time_of_day_reg <= time_of_day;
  end

  wire sweep_apply = sweep_valid_reg[SWEEP_STAGES-1] && !kill_mask[sweep_index_reg[SWEEP_STAGES-1]];
  wire [N-1:0] sweep_mask = sweep_apply ? onehot(sweep_index_reg[SWEEP_STAGES-1]) : {N{1'b0}};
  wire sweep_time_ok = sweep_hi_gt_reg || (sweep_hi_eq_reg && sweep_lo_ge_reg);
  wire sweep_changed = sweep_changed_reg[SWEEP_STAGES-1];

  // Keep the flags; a phase entry wins over a finish or a publication in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      fresh_reg      <= {N{1'b0}};
      changed_reg    <= {N{1'b0}};
      time_ok_reg    <= {N{1'b1}};
      known_reg      <= {N{1'b0}};
      published_reg  <= {N{1'b0}};
      configured_reg <= {N{1'b0}};
      scanned_reg    <= {N{1'b0}};
      in_phase_reg   <= {N{1'b0}};
    end else begin
      // A dropped indicative is scanned again, as its figures were not published
      fresh_reg <= (fresh_reg & ~finish_mask) | entry_mask | drop_mask;
      changed_reg    <= (changed_reg & ~sweep_mask & ~finish_mask) | (sweep_changed ? sweep_mask : {N{1'b0}});
      time_ok_reg    <= (time_ok_reg & ~sweep_mask & ~publish_mask & ~cfg_mask) | (sweep_time_ok ? sweep_mask : {N{1'b0}});
      known_reg <= (known_reg | publish_mask) & ~entry_mask;
      published_reg <= published_reg | publish_mask;
      configured_reg <= configured_reg | cfg_mask;
      scanned_reg <= scanned_reg | finish_mask;
      in_phase_reg <= (in_phase_reg | entry_mask) & ~leave_mask;
    end
  end

  // Last published figures and reference prices
  wire [FIG_W-1:0] figures_now = {
    figures_reg[`BW_IND_REF_PRICE] ? ref_rdata : figures_reg[FIG_W-1:FIG_W-`BW_PRICE_W],
    figures_reg[FIG_W-`BW_PRICE_W-1:0]
  };

  bw_ram_sp #(
      .DEPTH (N),
      .WIDTH (FIG_W),
      .ADDR_W(INDEX_W)
  ) u_figures (
      .clk  (clk),
      .en   (finish || publish),
      .we   (publish),
      .addr (job_reg),
      .wdata(figures_reg),
      .rdata(figures_rdata)
  );

  bw_ram_1r1w #(
      .DEPTH (N),
      .WIDTH (`BW_PRICE_W),
      .ADDR_W(INDEX_W)
  ) u_ref (
      .clk    (clk),
      .rd_en  (finish),
      .rd_addr(job_reg),
      .rd_data(ref_rdata),
      .wr_en  (ref_valid),
      .wr_addr(ref_instrument[INDEX_W-1:0]),
      .wr_data(ref_price)
  );

  // Run one job at a time: scan, compare, publish
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg           <= PHASE_IDLE;
      job_reg             <= {INDEX_W{1'b0}};
      started_reg         <= 1'b0;
      sync_owed_reg       <= 1'b0;
      sync_ask_reg        <= 1'b0;
      dropped_reg         <= 1'b0;
      start_version_reg   <= {`BW_BOOK_VER_W{1'b0}};
      start_epoch_reg     <= {`BW_EPOCH_W{1'b0}};
      published_pulse_reg <= 1'b0;
      abandoned_pulse_reg <= 1'b0;
    end else begin
      published_pulse_reg <= publish;
      abandoned_pulse_reg <= abandoned;
      // The scan unit starts at the first sync pulse, with the version of the sync op's commit
      if (sync_send && m_op_ready) sync_owed_reg <= 1'b1;
      else if (ind_sync) sync_owed_reg <= 1'b0;
      if (sync_ask_reg && m_op_ready) sync_ask_reg <= 1'b0;
      else if ((phase_reg == PHASE_SCAN) && started_reg && sync_req && !sync_owed_reg && !res_valid)
        sync_ask_reg <= 1'b1;
      if (job_fire) started_reg <= 1'b0;
      else if (scan_start) started_reg <= 1'b1;
      if (scan_start) begin
        start_version_reg <= ver_version;
        start_epoch_reg   <= ver_epoch;
      end

      case (phase_reg)
        PHASE_IDLE: begin
          if (job_fire) begin
            phase_reg   <= PHASE_SYNC;
            job_reg     <= choice_reg;
            dropped_reg <= 1'b0;
          end
        end
        PHASE_SYNC: begin
          // The sync op goes out even when an uncross has already ended the job
          if (abandoned) dropped_reg <= 1'b1;
          if (m_op_ready) phase_reg <= (dropped_reg || abandoned) ? PHASE_IDLE : PHASE_SCAN;
        end
        PHASE_SCAN: begin
          if (res_valid) phase_reg <= res_abandoned ? PHASE_IDLE : PHASE_READ;
        end
        PHASE_READ: begin
          phase_reg <= PHASE_COMPARE;
        end
        PHASE_COMPARE: begin
          if (!known_reg[job_reg] || (figures_now != figures_rdata)) phase_reg <= PHASE_ISSUE;
          else phase_reg <= PHASE_IDLE;
        end
        PHASE_ISSUE: begin
          if (m_op_ready && !sync_ask_reg) phase_reg <= PHASE_WAIT;
        end
        PHASE_WAIT: begin
          if (ind_published || ind_dropped) phase_reg <= PHASE_IDLE;
        end
        default: phase_reg <= PHASE_IDLE;
      endcase
    end
  end

  // Hold the scan's figures, with the reference price put in once it is read
  always @(posedge clk) begin
    if (finish) figures_reg <= {res_price, res_volume, res_imbalance, res_flags};
    else if (phase_reg == PHASE_COMPARE) figures_reg <= figures_now;
  end

  // Form the sync op or the indicative op
  reg [`BW_OP_W-1:0] op;
  always @(*) begin
    op               = {`BW_OP_W{1'b0}};
    op[`BW_OP_CODE]  = `BW_OP_INDICATIVE;
    op[`BW_OP_INSTR] = {{(`BW_INSTR_W - INDEX_W) {1'b0}}, job_reg};
    if (sync_send) begin
      op[`BW_OP_FLAGS] = 8'd1 << `BW_IND_SYNC;
    end else begin
      op[`BW_OP_PRICE] = figures_reg[FIG_W-1:FIG_W-`BW_PRICE_W];
      op[`BW_OP_VOLUME] = figures_reg[FLAGS_W+2*SUM_W-1:FLAGS_W+SUM_W];
      op[`BW_OP_FLAGS] = {{(8 - FLAGS_W) {1'b0}}, figures_reg[FLAGS_W-1:0]};
      // Carry the version's low 16 bits in the message
      op[`BW_OP_AUX] = {
        start_version_reg[`BW_MSG_VERSION_W-1:0], figures_reg[FLAGS_W+SUM_W-1:FLAGS_W]
      };
      op[`BW_OP_EPOCH] = start_epoch_reg;
    end
  end

  assign job_instrument      = {{(`BW_INSTR_W - INDEX_W) {1'b0}}, choice_reg};
  assign m_op_valid          = sync_send || (phase_reg == PHASE_ISSUE);
  assign m_op_data           = op;
  assign ind_published_pulse = published_pulse_reg;
  assign ind_abandoned_pulse = abandoned_pulse_reg;

endmodule
