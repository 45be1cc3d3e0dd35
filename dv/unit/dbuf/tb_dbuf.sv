`include "kmr_defs.vh"

module tb_dbuf;

  // one bench per line buffer size of a slice, all running the same mode
  bit engine_done;
  bit home_done;
  bit writeback_done;

  tb_dbuf_bench #(.ENTRIES(`KMR_DBUF_ENGINE_LINES)) u_engine (.done(engine_done));

  tb_dbuf_bench #(.ENTRIES(`KMR_DBUF_HOME_LINES)) u_home (.done(home_done));

  tb_dbuf_bench #(.ENTRIES(`KMR_DBUF_WB_LINES)) u_writeback (.done(writeback_done));

  initial begin
    wait (engine_done && home_done && writeback_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
