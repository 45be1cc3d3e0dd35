`include "kmr_defs.vh"

module kmr_scrub #(
    parameter INDEX_W    = `KMR_DIR_SET_W,
    parameter INTERVAL_W = 24,
    parameter WAIT_LIMIT = 15
) (
    input clk,
    input rst,
    input s_enable,

    input [INTERVAL_W-1:0] cfg_scrub_interval,

    output m_valid,
    output m_late,
    input m_ready,
    output [INDEX_W-1:0] m_index
);

  localparam AGE_W = $clog2(WAIT_LIMIT + 1);
  localparam [AGE_W-1:0] AGE_LIMIT = WAIT_LIMIT;

  // an interval of zero stops the walk
  reg [INTERVAL_W-1:0] wait_reg;
  reg [INTERVAL_W-1:0] wait_next;
  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_next;
  reg pending_reg;
  reg pending_next;
  reg [AGE_W-1:0] age_reg;
  reg [AGE_W-1:0] age_next;

  wire accept;
  wire enabled;
  wire expired;

  assign enabled = s_enable & (|cfg_scrub_interval);
  assign accept  = pending_reg & m_ready;
  assign expired = wait_reg <= {{(INTERVAL_W - 1) {1'b0}}, 1'b1};

  // The interval runs from one read falling due to the next, also while a read waits for a slot,
  // so a read that waits less than SCRUB cycles does not delay the reads after it. A read that is
  // still waiting when the next one falls due is followed at once by that one.
  always @* begin
    wait_next = wait_reg;
    index_next = index_reg;
    pending_next = pending_reg & ~accept;
    if (accept) begin
      index_next = index_reg + 1'b1;
    end
    if (enabled) begin
      if (expired & (~pending_reg | accept)) begin
        pending_next = 1'b1;
        wait_next = cfg_scrub_interval;
      end else if (wait_reg > cfg_scrub_interval) begin
        wait_next = cfg_scrub_interval;
      end else if (~expired) begin
        wait_next = wait_reg - 1'b1;
      end
    end
  end

  // cycles the offered read has waited
  always @* begin
    age_next = age_reg;
    if (~pending_reg | accept) begin
      age_next = {AGE_W{1'b0}};
    end else if (age_reg != AGE_LIMIT) begin
      age_next = age_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wait_reg <= {INTERVAL_W{1'b0}};
      index_reg <= {INDEX_W{1'b0}};
      pending_reg <= 1'b0;
      age_reg <= {AGE_W{1'b0}};
    end else begin
      wait_reg <= wait_next;
      index_reg <= index_next;
      pending_reg <= pending_next;
      age_reg <= age_next;
    end
  end

  assign m_valid = pending_reg;
  assign m_late  = pending_reg & (age_reg == AGE_LIMIT);
  assign m_index = index_reg;

endmodule
