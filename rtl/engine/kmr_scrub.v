`include "kmr_defs.vh"

module kmr_scrub #(
    parameter INDEX_W    = `KMR_DIR_SET_W,
    parameter INTERVAL_W = 24
) (
    input clk,
    input rst,
    input s_enable,

    input [INTERVAL_W-1:0] cfg_scrub_interval,

    output m_valid,
    input m_ready,
    output [INDEX_W-1:0] m_index
);

  // an interval of zero stops the walk
  reg [INTERVAL_W-1:0] wait_reg;
  reg [INTERVAL_W-1:0] wait_next;
  reg [INDEX_W-1:0] index_reg;
  reg [INDEX_W-1:0] index_next;
  reg pending_reg;
  reg pending_next;

  wire accept;
  wire enabled;

  assign enabled = s_enable & (|cfg_scrub_interval);
  assign accept  = pending_reg & m_ready;

  // The wait starts one below the interval, so a read is offered exactly every SCRUB cycles while
  // the lookup takes it at once. A shorter interval written while waiting takes effect at once.
  wire [INTERVAL_W-1:0] interval_less_one;

  assign interval_less_one = cfg_scrub_interval - 1'b1;

  always @* begin
    wait_next = wait_reg;
    index_next = index_reg;
    pending_next = pending_reg;
    if (accept) begin
      pending_next = enabled & (interval_less_one == {INTERVAL_W{1'b0}});
      index_next = index_reg + 1'b1;
      wait_next = interval_less_one;
    end else if (!pending_reg && enabled) begin
      if (wait_reg <= {{(INTERVAL_W - 1) {1'b0}}, 1'b1}) begin
        pending_next = 1'b1;
      end else if (wait_reg > interval_less_one) begin
        wait_next = interval_less_one;
      end else begin
        wait_next = wait_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      wait_reg <= {INTERVAL_W{1'b0}};
      index_reg <= {INDEX_W{1'b0}};
      pending_reg <= 1'b0;
    end else begin
      wait_reg <= wait_next;
      index_reg <= index_next;
      pending_reg <= pending_next;
    end
  end

  assign m_valid = pending_reg;
  assign m_index = index_reg;

endmodule
