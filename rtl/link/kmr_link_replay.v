`include "kmr_defs.vh"

module kmr_link_replay #(
    parameter SEQ_W  = `KMR_SEQ_W,
    parameter BODY_W = `KMR_FLIT_CRC_DATA_W - 2 * `KMR_SEQ_W - `KMR_VCS * 8
) (
    input clk,
    input rst,

    input [15:0] cfg_replay_timeout,

    input s_up,
    input s_active,
    input s_phy_ready,

    input s_ack_valid,
    input [SEQ_W-1:0] s_ack,
    input s_nak_valid,
    input [SEQ_W-1:0] s_nak_seq,

    input s_new,
    output [SEQ_W-1:0] m_next_seq,
    output m_full,
    output m_block,

    output m_replay_valid,
    input s_replay_take,
    output [SEQ_W-1:0] m_replay_seq,
    output [BODY_W-1:0] m_replay_body,

    input s_write,
    input [SEQ_W-1:0] s_write_seq,
    input [BODY_W-1:0] s_write_body,

    output m_retrain,
    output m_fail,
    output m_evt_replay
);

  localparam DEPTH = 1 << SEQ_W;
  localparam [SEQ_W-1:0] SEQ_ONE = 1;
  localparam [3:0] RETRAIN_LIMIT = `KMR_REPLAY_RETRAIN_LIMIT;
  localparam [15:0] DEFAULT_TIMEOUT = 16'd1024;

  localparam [1:0] PHASE_IDLE = 2'd0;
  localparam [1:0] PHASE_WAIT = 2'd1;
  localparam [1:0] PHASE_ACTIVE = 2'd2;

  reg [SEQ_W-1:0] next_seq_reg;
  reg [SEQ_W-1:0] next_seq_plus_reg;
  reg [SEQ_W-1:0] next_seq_minus_reg;
  reg [SEQ_W-1:0] acked_reg;
  reg full_reg;
  reg empty_reg;
  reg [1:0] phase_reg;
  reg [1:0] phase_next;
  reg [SEQ_W-1:0] pointer_reg;
  reg [SEQ_W-1:0] pointer_next;
  reg [3:0] count_reg;
  reg [3:0] count_next;
  reg retrained_reg;
  reg resume_reg;
  reg ready_reg;
  reg [15:0] timer_reg;
  reg [15:0] limit_reg;
  reg timeout_reg;
  reg evt_replay_reg;
  reg nak_reg;

  wire [SEQ_W-1:0] acked_next;
  wire progress;
  wire [SEQ_W-1:0] nak_offset;
  wire [SEQ_W-1:0] unacked;
  wire nak_in_window;
  wire nak_go;
  wire timeout_go;
  wire resume_go;
  wire trigger;
  wire counted;
  wire empty_after;
  wire quiet_good;
  wire zero;
  wire limit_hit;
  wire retrain_go;
  wire fail_go;
  wire replay_go;
  wire restart;
  wire last;

  assign m_next_seq = next_seq_reg;
  assign m_full = full_reg;
  assign m_replay_valid = phase_reg == PHASE_ACTIVE;
  assign m_replay_seq = pointer_reg;
  assign m_retrain = retrain_go;
  assign m_fail = fail_go;
  assign m_evt_replay = ~rst & evt_replay_reg;

  // acknowledgement
  assign acked_next = s_active & s_ack_valid ? s_ack : acked_reg;
  assign progress = s_active & s_ack_valid & (s_ack != acked_reg);

  always @(posedge clk) begin
    if (rst) begin
      next_seq_reg <= {SEQ_W{1'b0}};
      next_seq_plus_reg <= SEQ_ONE;
      next_seq_minus_reg <= {SEQ_W{1'b1}};
      acked_reg <= {SEQ_W{1'b1}};
      full_reg <= 1'b0;
      empty_reg <= 1'b1;
    end else begin
      acked_reg <= acked_next;
      if (s_new) begin
        next_seq_reg <= next_seq_plus_reg;
        next_seq_plus_reg <= next_seq_plus_reg + SEQ_ONE;
        next_seq_minus_reg <= next_seq_reg;
        full_reg <= acked_next == next_seq_plus_reg;
        empty_reg <= acked_next == next_seq_reg;
      end else begin
        full_reg  <= acked_next == next_seq_reg;
        empty_reg <= acked_next == next_seq_minus_reg;
      end
    end
  end

  // A NAK counts only when it names a flit sent and not acknowledged, after its own ACK is taken.
  // The window check is registered, so a NAK acts one cycle after it arrives and the compare stays
  // off the path that holds new flits back.
  assign nak_offset = s_nak_seq - acked_next - SEQ_ONE;
  assign unacked = next_seq_minus_reg - acked_next;
  assign nak_in_window = s_up & s_nak_valid & (nak_offset < unacked);

  always @(posedge clk) begin
    if (rst) begin
      nak_reg <= 1'b0;
    end else begin
      nak_reg <= nak_in_window;
    end
  end

  // replay requests, each of which holds new flits back in the cycle it is seen
  assign nak_go = s_up & nak_reg;
  assign timeout_go = s_up & timeout_reg;
  assign resume_go = s_up & resume_reg & s_phy_ready;
  assign trigger = nak_go | timeout_go | resume_go;
  assign empty_after = acked_next == next_seq_minus_reg;
  assign m_block = (phase_reg != PHASE_IDLE) | trigger;
  assign last = pointer_reg == next_seq_minus_reg;

  // a timeout with nothing unacknowledged is a silent period, counted like a replay
  assign quiet_good = s_active & s_ack_valid & empty_reg;
  assign zero = progress | quiet_good;
  assign counted = ((nak_go & ~empty_after) | timeout_go) & ~zero;
  assign limit_hit = counted & (count_reg == RETRAIN_LIMIT);
  assign replay_go = trigger & ~empty_after & ~limit_hit;
  assign retrain_go = limit_hit & ~retrained_reg;
  assign fail_go = limit_hit & retrained_reg;

  always @* begin
    phase_next   = phase_reg;
    pointer_next = pointer_reg;
    if (zero || limit_hit) begin
      count_next = 4'd0;
    end else if (counted) begin
      count_next = count_reg + 4'd1;
    end else begin
      count_next = count_reg;
    end
    if (!s_up || limit_hit) begin
      phase_next = PHASE_IDLE;
    end else if (trigger) begin
      phase_next   = replay_go ? PHASE_WAIT : PHASE_IDLE;
      pointer_next = acked_next + SEQ_ONE;
    end else if (phase_reg == PHASE_WAIT) begin
      phase_next = PHASE_ACTIVE;
    end else if (phase_reg == PHASE_ACTIVE && s_replay_take) begin
      pointer_next = pointer_reg + SEQ_ONE;
      if (last) begin
        phase_next = PHASE_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_IDLE;
      pointer_reg <= {SEQ_W{1'b0}};
      count_reg <= 4'd0;
      retrained_reg <= 1'b0;
      resume_reg <= 1'b0;
      ready_reg <= 1'b0;
      evt_replay_reg <= 1'b0;
    end else begin
      phase_reg <= phase_next;
      pointer_reg <= pointer_next;
      count_reg <= count_next;
      ready_reg <= s_phy_ready;
      evt_replay_reg <= replay_go & ~resume_go;
      if (retrain_go) begin
        retrained_reg <= 1'b1;
      end else if (progress) begin
        retrained_reg <= 1'b0;
      end
      if (retrain_go || (s_up && ready_reg && !s_phy_ready)) begin
        resume_reg <= 1'b1;
      end else if (resume_go) begin
        resume_reg <= 1'b0;
      end
    end
  end

  // timeout, restarted by progress, by a replay, by a good flit with nothing unacknowledged and by
  // the first flit sent after that
  assign restart = ~s_up | ~s_phy_ready | zero | replay_go | limit_hit | (s_new & empty_reg);

  // The timer counts from one, so the limit needs no decrement, and in two halves, so that no
  // carry runs through all sixteen bits.
  always @(posedge clk) begin
    if (rst) begin
      timer_reg   <= 16'd1;
      limit_reg   <= DEFAULT_TIMEOUT;
      timeout_reg <= 1'b0;
    end else begin
      limit_reg <= cfg_replay_timeout == 16'd0 ? DEFAULT_TIMEOUT : cfg_replay_timeout;
      if (restart || timeout_reg) begin
        timer_reg   <= 16'd1;
        timeout_reg <= 1'b0;
      end else begin
        timer_reg[7:0] <= timer_reg[7:0] + 8'd1;
        if (&timer_reg[7:0]) begin
          timer_reg[15:8] <= timer_reg[15:8] + 8'd1;
        end
        timeout_reg <= timer_reg == limit_reg;
      end
    end
  end

  // replay buffer
  kmr_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(BODY_W)
  ) u_buffer (
      .clk(clk),
      .rst(rst),
      .s_read(s_replay_take),
      .s_read_address(pointer_reg),
      .m_read_data(m_replay_body),
      .s_write(s_write),
      .s_write_address(s_write_seq),
      .s_write_data(s_write_body)
  );

endmodule
