`include "kmr_defs.vh"

module tb_mem_slave #(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst,

    input  logic                       awvalid,
    output logic                       awready,
    input  logic [  `KMR_AXI_ID_W-1:0] awid,
    input  logic [`KMR_AXI_ADDR_W-1:0] awaddr,
    input  logic [                7:0] awlen,
    input  logic [                2:0] awsize,
    input  logic [                1:0] awburst,
    input  logic                       awuser,
    input  logic                       wvalid,
    output logic                       wready,
    input  logic [`KMR_AXI_DATA_W-1:0] wdata,
    input  logic [               31:0] wstrb,
    input  logic                       wlast,
    input  logic                       wuser,
    output logic                       bvalid,
    input  logic                       bready,
    output logic [  `KMR_AXI_ID_W-1:0] bid,
    output logic [                1:0] bresp,
    input  logic                       arvalid,
    output logic                       arready,
    input  logic [  `KMR_AXI_ID_W-1:0] arid,
    input  logic [`KMR_AXI_ADDR_W-1:0] araddr,
    input  logic [                7:0] arlen,
    input  logic [                2:0] arsize,
    input  logic [                1:0] arburst,
    output logic                       rvalid,
    input  logic                       rready,
    output logic [  `KMR_AXI_ID_W-1:0] rid,
    output logic [`KMR_AXI_DATA_W-1:0] rdata,
    output logic [                1:0] rresp,
    output logic                       rlast,
    output logic                       ruser
);

  localparam int BEAT_W = `KMR_AXI_DATA_W;
  localparam int ID_W = `KMR_AXI_ID_W;
  localparam int LINE_W = `KMR_LINE_W;

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [BEAT_W-1:0] beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    line_t line;
    int beat;
    longint due;
  } read_t;

  typedef struct {
    logic [ID_W-1:0] id;
    line_t line;
  } address_t;

  typedef struct {
    logic [ID_W-1:0] id;
    longint due;
  } write_t;

  // settings, in percent
  int ar_ready_pct;
  int aw_ready_pct;
  int w_ready_pct;
  int read_error_pct;
  int read_poison_pct;
  int write_error_pct;
  int exokay_pct;
  int latency_min;
  int latency_max;
  int r_valid_pct;
  int b_valid_pct;

  // memory, two beats and their poison per line
  logic [2*BEAT_W-1:0] data_mem[line_t];
  logic [1:0] poison_mem[line_t];

  read_t reads[$];
  address_t write_addresses[$];
  beat_t write_beats[$];
  bit write_beat_poison[$];
  write_t writes[$];
  longint now;
  int current_read;

  initial begin
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct = 70;
    read_error_pct = 0;
    read_poison_pct = 0;
    write_error_pct = 0;
    exokay_pct = 0;
    latency_min = 2;
    latency_max = 40;
    r_valid_pct = 85;
    b_valid_pct = 80;
    void'($value$plusargs("r_valid=%d", r_valid_pct));
    void'($value$plusargs("b_valid=%d", b_valid_pct));
    void'($value$plusargs("ar_ready=%d", ar_ready_pct));
    void'($value$plusargs("aw_ready=%d", aw_ready_pct));
    void'($value$plusargs("w_ready=%d", w_ready_pct));
    void'($value$plusargs("read_error=%d", read_error_pct));
    void'($value$plusargs("read_poison=%d", read_poison_pct));
    void'($value$plusargs("write_error=%d", write_error_pct));
    void'($value$plusargs("exokay=%d", exokay_pct));
    void'($value$plusargs("latency_min=%d", latency_min));
    void'($value$plusargs("latency_max=%d", latency_max));
    now = 0;
    current_read = -1;
    awready = 0;
    wready = 0;
    arready = 0;
    bvalid = 0;
    rvalid = 0;
    bid = '0;
    bresp = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 0;
    ruser = 0;
  end

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < BEAT_W / 32; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic [1:0] pick_resp(int error_pct);
    if (chance(error_pct)) begin
      return chance(50) ? 2'b10 : 2'b11;
    end
    return chance(exokay_pct) ? 2'b01 : 2'b00;
  endfunction

  always @(posedge clk) begin
    now <= now + 1;
    if (rst) begin
      reads.delete();
      write_addresses.delete();
      write_beats.delete();
      write_beat_poison.delete();
      writes.delete();
      current_read <= -1;
      awready <= 0;
      wready <= 0;
      arready <= 0;
      bvalid <= 0;
      rvalid <= 0;
    end else begin
      // address and data acceptance
      if (arvalid && arready) begin
        read_t entry;
        entry.id   = arid;
        entry.line = araddr[`KMR_AXI_ADDR_W-1:`KMR_LINE_OFFSET_W];
        entry.beat = 0;
        entry.due  = now + latency_min + $urandom_range(latency_max - latency_min);
        reads.push_back(entry);
      end
      if (awvalid && awready) begin
        address_t entry;
        entry.id   = awid;
        entry.line = awaddr[`KMR_AXI_ADDR_W-1:`KMR_LINE_OFFSET_W];
        write_addresses.push_back(entry);
      end
      if (wvalid && wready) begin
        write_beats.push_back(wdata);
        write_beat_poison.push_back(wuser);
      end

      // a write lands when its address and both beats are in
      while (write_addresses.size() != 0 && write_beats.size() >= 2) begin
        address_t entry;
        write_t   response;
        entry = write_addresses.pop_front();
        data_mem[entry.line][BEAT_W-1:0] = write_beats.pop_front();
        data_mem[entry.line][2*BEAT_W-1:BEAT_W] = write_beats.pop_front();
        poison_mem[entry.line][0] = write_beat_poison.pop_front();
        poison_mem[entry.line][1] = write_beat_poison.pop_front();
        response.id = entry.id;
        response.due = now + latency_min + $urandom_range(latency_max - latency_min);
        writes.push_back(response);
      end

      arready <= chance(ar_ready_pct);
      awready <= chance(aw_ready_pct);
      wready  <= chance(w_ready_pct);

      // write responses in any order
      if (!bvalid || bready) begin
        int ready_index[$];
        bvalid <= 0;
        ready_index = writes.find_index with (item.due <= now);
        if (ready_index.size() != 0 && chance(b_valid_pct)) begin
          int pick;
          pick = ready_index[$urandom_range(ready_index.size()-1)];
          bvalid <= 1;
          bid <= writes[pick].id;
          bresp <= pick_resp(write_error_pct);
          writes.delete(pick);
        end
      end

      // read beats in any order across IDs, in order within a burst
      if (!rvalid || rready) begin
        int ready_index[$];
        rvalid <= 0;
        ready_index = reads.find_index with (item.due <= now);
        if (ready_index.size() != 0 && chance(r_valid_pct)) begin
          int pick;
          logic [1:0] resp;
          bit poison;
          beat_t value;
          line_t line;
          int beat;
          pick   = ready_index[$urandom_range(ready_index.size()-1)];
          line   = reads[pick].line;
          beat   = reads[pick].beat;
          resp   = pick_resp(read_error_pct);
          poison = chance(read_poison_pct);
          value  = random_beat();
          if (data_mem.exists(line)) begin
            logic [2*BEAT_W-1:0] stored;
            logic [1:0] stored_poison;
            stored = data_mem[line];
            stored_poison = poison_mem[line];
            poison = poison | stored_poison[beat];
            if (!resp[1]) begin
              value = stored[beat*BEAT_W+:BEAT_W];
            end
          end
          rvalid <= 1;
          rid <= reads[pick].id;
          rdata <= value;
          rresp <= resp;
          rlast <= beat == 1;
          ruser <= poison;
          if (beat == 1) begin
            reads.delete(pick);
          end else begin
            reads[pick].beat = 1;
          end
        end
      end
    end
  end

endmodule
