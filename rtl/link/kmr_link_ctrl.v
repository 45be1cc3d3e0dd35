module kmr_link_ctrl (
    input clk,
    input rst,

    input [15:0] cfg_retrain_timeout,

    input s_init,
    input s_init_ack,
    input s_other,
    input s_sent_init_ack,
    input s_retrain,
    input s_fail,
    input s_contain,

    output m_phy_retrain_req,
    input  s_phy_retrain_done,
    input  s_phy_retrain_ok,

    output m_init,
    output m_quiet,
    output m_got_init,
    output m_up,
    output m_open,
    output m_down,
    output m_evt_retrain
);

  localparam [1:0] STATE_INIT = 2'd0;
  localparam [1:0] STATE_UP = 2'd1;
  localparam [1:0] STATE_RETRAIN = 2'd2;
  localparam [1:0] STATE_DOWN = 2'd3;
  localparam [15:0] DEFAULT_TIMEOUT = 16'd4096;

  reg [1:0] state_reg;
  reg [1:0] state_next;
  reg got_init_reg;
  reg got_init_next;
  reg ack_seen_reg;
  reg sent_ack_reg;
  reg [15:0] timer_reg;
  reg [15:0] limit_reg;
  reg evt_retrain_reg;

  // up once an INIT_ACK has gone each way, or once the partner shows it is up with any other flit
  always @* begin
    state_next = state_reg;
    got_init_next = got_init_reg | s_init | s_init_ack;
    case (state_reg)
      STATE_INIT: begin
        if ((got_init_reg && s_other) || (ack_seen_reg && sent_ack_reg)) begin
          state_next = STATE_UP;
        end
      end
      STATE_UP: begin
        if (s_init || s_fail) begin
          state_next = STATE_DOWN;
        end else if (s_retrain) begin
          state_next = STATE_RETRAIN;
        end
      end
      STATE_RETRAIN: begin
        if (s_init) begin
          state_next = STATE_DOWN;
        end else if (s_phy_retrain_done) begin
          state_next = s_phy_retrain_ok ? STATE_UP : STATE_DOWN;
        end else if (timer_reg == limit_reg) begin
          state_next = STATE_DOWN;
        end
      end
      default: state_next = STATE_DOWN;
    endcase

    // containment by the bridge overrides every state
    if (s_contain) begin
      state_next = STATE_DOWN;
    end
  end

  // The retrain timer counts from one, so the limit needs no decrement, and in two halves, so that
  // no carry runs through all sixteen bits.
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= STATE_INIT;
      got_init_reg <= 1'b0;
      ack_seen_reg <= 1'b0;
      sent_ack_reg <= 1'b0;
      timer_reg <= 16'd1;
      limit_reg <= DEFAULT_TIMEOUT;
      evt_retrain_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      got_init_reg <= got_init_next;
      ack_seen_reg <= ack_seen_reg | (s_init_ack & (state_reg == STATE_INIT));
      sent_ack_reg <= sent_ack_reg | s_sent_init_ack;
      if (state_reg == STATE_RETRAIN) begin
        timer_reg[7:0] <= timer_reg[7:0] + 8'd1;
        if (&timer_reg[7:0]) begin
          timer_reg[15:8] <= timer_reg[15:8] + 8'd1;
        end
      end else begin
        timer_reg <= 16'd1;
      end
      limit_reg <= cfg_retrain_timeout == 16'd0 ? DEFAULT_TIMEOUT : cfg_retrain_timeout;
      evt_retrain_reg <= (state_reg == STATE_UP) & (state_next == STATE_RETRAIN);
    end
  end

  // the state decodes read as idle while in reset
  assign m_phy_retrain_req = ~rst & (state_reg == STATE_RETRAIN);
  assign m_init = ~rst & (state_reg == STATE_INIT);
  assign m_quiet = ~rst & ((state_reg == STATE_RETRAIN) | (state_reg == STATE_DOWN));
  assign m_got_init = ~rst & got_init_reg;
  assign m_up = ~rst & (state_reg == STATE_UP);
  assign m_open = ~rst & ((state_reg == STATE_UP) | (state_reg == STATE_RETRAIN));
  assign m_down = ~rst & (state_reg == STATE_DOWN);
  assign m_evt_retrain = ~rst & evt_retrain_reg;

endmodule
