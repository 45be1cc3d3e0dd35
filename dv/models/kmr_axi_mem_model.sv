`include "kmr_defs.vh"

module kmr_axi_mem_model
  import kmr_ref_pkg::*;
#(
    parameter int SOCKET = 0,
    parameter int PORT   = 0
) (
    input logic clk,
    input logic rst,

    // write address and data
    input  logic                       s_axi_awvalid,
    output logic                       s_axi_awready,
    input  logic [  `KMR_AXI_ID_W-1:0] s_axi_awid,
    input  logic [`KMR_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [                7:0] s_axi_awlen,
    input  logic [                2:0] s_axi_awsize,
    input  logic [                1:0] s_axi_awburst,
    input  logic                       s_axi_awuser,
    input  logic                       s_axi_wvalid,
    output logic                       s_axi_wready,
    input  logic [`KMR_AXI_DATA_W-1:0] s_axi_wdata,
    input  logic [               31:0] s_axi_wstrb,
    input  logic                       s_axi_wlast,
    input  logic                       s_axi_wuser,

    // write response
    output logic                     s_axi_bvalid,
    input  logic                     s_axi_bready,
    output logic [`KMR_AXI_ID_W-1:0] s_axi_bid,
    output logic [              1:0] s_axi_bresp,

    // read address and data
    input  logic                       s_axi_arvalid,
    output logic                       s_axi_arready,
    input  logic [  `KMR_AXI_ID_W-1:0] s_axi_arid,
    input  logic [`KMR_AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [                7:0] s_axi_arlen,
    input  logic [                2:0] s_axi_arsize,
    input  logic [                1:0] s_axi_arburst,
    output logic                       s_axi_rvalid,
    input  logic                       s_axi_rready,
    output logic [  `KMR_AXI_ID_W-1:0] s_axi_rid,
    output logic [`KMR_AXI_DATA_W-1:0] s_axi_rdata,
    output logic [                1:0] s_axi_rresp,
    output logic                       s_axi_rlast,
    output logic                       s_axi_ruser
);

  localparam int LINE_W = `KMR_LINE_W;
  localparam int BEAT_W = `KMR_BEAT_W;
  localparam int DATA_W = 2 * BEAT_W;
  localparam int ID_W = `KMR_AXI_ID_W;
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [2:0] SIZE_32_BYTES = 3'd5;
  localparam int MILLION = 1_000_000;

  typedef struct {
    bit [DATA_W-1:0] data;
    bit [1:0] poison;
  } line_t;

  typedef struct {
    bit [ID_W-1:0] id;
    bit [LINE_W-1:0] line;
    bit user;
  } address_t;

  typedef struct {
    bit [BEAT_W-1:0] data;
    bit last;
    bit user;
  } beat_t;

  typedef struct {
    bit [ID_W-1:0] id;
    bit [LINE_W-1:0] line;
    bit [DATA_W-1:0] data;
    bit [1:0] poison;
    bit applied;
    longint due;
  } write_t;

  typedef struct {
    bit [ID_W-1:0] id;
    bit [LINE_W-1:0] line;
    longint due;
  } read_t;

  // a read burst being returned, beat by beat
  typedef struct {
    bit [ID_W-1:0] id;
    bit [DATA_W-1:0] data;
    bit [1:0] poison;
    bit [3:0] resp;
    bit beat;
  } burst_t;

  // knobs
  int read_latency = 20;
  int read_jitter = 10;
  int write_latency = 20;
  int write_jitter = 10;
  int ready_percent = 100;
  int interleave = 2;
  bit reorder = 1'b1;
  bit stale_reads = 1'b0;
  bit check_read_after_write = 1'b1;
  int read_error_per_million = 0;
  int poison_per_million = 0;
  int write_error_per_million = 0;
  int exokay_per_million = 0;
  bit allow_errors = 1'b0;

  // statistics
  longint cycle;
  longint writes;
  longint reads;
  longint poisoned_writes;
  longint read_errors;
  longint write_errors;
  longint poisoned_beats;
  longint stale_served;
  int writes_max;
  int reads_max;

  // state
  line_t memory[bit [LINE_W-1:0]];
  address_t aw_queue[$];
  beat_t w_queue[$];
  write_t write_list[$];
  read_t read_list[$];
  burst_t bursts[$];
  bit b_busy;
  int b_index;
  bit [1:0] b_resp;
  bit r_busy;
  bit held_aw;
  bit held_w;
  bit held_ar;
  bit [63:0] held_aw_payload;
  bit [BEAT_W+2:0] held_w_payload;
  bit [63:0] held_ar_payload;

  function automatic void protocol_error(string text);
    $display("TEST FAILED: memory socket %0d port %0d cycle %0d: %s", SOCKET, PORT, cycle, text);
    $fatal(1);
  endfunction

  function automatic void check(int code);
    if (code != KMR_REF_OK) begin
      $display("TEST FAILED: memory socket %0d port %0d cycle %0d: %s", SOCKET, PORT, cycle,
               kmr_ref_message());
      $fatal(1);
    end
  endfunction

  function automatic bit chance(int per_million);
    return per_million > 0 && $urandom_range(MILLION - 1) < per_million;
  endfunction

  // backdoor
  function automatic line_t read_line(bit [LINE_W-1:0] line);
    line_t entry;
    if (memory.exists(line)) return memory[line];
    void'(kmr_ref_initial_data(longint'(line), entry.data));
    entry.poison = 2'b00;
    return entry;
  endfunction

  function automatic bit [1:0] poison_of(bit [LINE_W-1:0] line);
    return memory.exists(line) ? memory[line].poison : 2'b00;
  endfunction

  function automatic void poison_line(bit [LINE_W-1:0] line);
    line_t entry = read_line(line);
    entry.poison = 2'b11;
    memory[line] = entry;
  endfunction

  function automatic bit idle();
    return aw_queue.size() == 0 && w_queue.size() == 0 && write_list.size() == 0 && read_list.size() == 0 &&
        bursts.size() == 0 && !r_busy;
  endfunction

  function automatic void report();
    $display(
        "memory %0d.%0d: writes %0d (%0d poisoned, %0d error responses), reads %0d (%0d with errors, %0d poisoned beats), %0d served past a pending write, outstanding max %0d/%0d",
        SOCKET, PORT, writes, poisoned_writes, write_errors, reads, read_errors, poisoned_beats,
        stale_served, writes_max, reads_max);
  endfunction

  // address checks shared by both channels
  function automatic bit [LINE_W-1:0] check_address(string channel,
                                                    bit [`KMR_AXI_ADDR_W-1:0] address,
                                                    bit [7:0] len, bit [2:0] size, bit [1:0] burst);
    bit [LINE_W-1:0] line = address[`KMR_AXI_ADDR_W-1:`KMR_LINE_OFFSET_W];
    bit [`KMR_SLICE_W-1:0] slice = `KMR_SLICE_OF(line);
    if (address[`KMR_LINE_OFFSET_W-1:0] != 0)
      protocol_error($sformatf("%s address %h is not line aligned", channel, address));
    if (len != 8'd1 || size != SIZE_32_BYTES || burst != BURST_INCR)
      protocol_error($sformatf(
                     "%s burst len %0d size %0d type %0d, expected two 32-byte INCR beats",
                     channel,
                     len,
                     size,
                     burst
                     ));
    if (int'(slice[0]) != PORT)
      protocol_error($sformatf("%s line %h of slice %0d on port %0d", channel, line, slice, PORT));
    if (int'(line[`KMR_LINE_HOME]) != SOCKET)
      protocol_error($sformatf(
                     "%s line %h is homed at socket %0d", channel, line, line[`KMR_LINE_HOME]));
    return line;
  endfunction

  function automatic bit write_pending(bit [LINE_W-1:0] line, bit [ID_W-1:0] id, bit by_id);
    foreach (aw_queue[index]) begin
      if (by_id ? aw_queue[index].id == id : aw_queue[index].line == line) return 1'b1;
    end
    foreach (write_list[index]) begin
      if (by_id ? write_list[index].id == id : write_list[index].line == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit read_pending(bit [ID_W-1:0] id);
    foreach (read_list[index]) if (read_list[index].id == id) return 1'b1;
    foreach (bursts[index]) if (bursts[index].id == id) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void apply(int index);
    line_t entry;
    entry.data = write_list[index].data;
    entry.poison = write_list[index].poison;
    memory[write_list[index].line] = entry;
    write_list[index].applied = 1'b1;
    check(kmr_ref_mem_write(
          SOCKET, longint'(write_list[index].line), entry.data, int'(|entry.poison)));
  endfunction

  function automatic longint due_after(int latency, int jitter);
    return cycle + longint'(latency) + (jitter > 0 ? longint'($urandom_range(jitter)) : 0);
  endfunction

  // Pick the next response among those that are due, keeping the order within one id.
  function automatic int pick_write();
    int candidates[$];
    for (int index = 0; index < write_list.size(); index++) begin
      bit older_same_id = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (write_list[older].id == write_list[index].id) older_same_id = 1'b1;
      end
      if (write_list[index].due <= cycle && !older_same_id) candidates.push_back(index);
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return reorder ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
  endfunction

  function automatic int pick_read();
    int candidates[$];
    for (int index = 0; index < read_list.size(); index++) begin
      bit older_same_id = 1'b0;
      for (int older = 0; older < index; older++) begin
        if (read_list[older].id == read_list[index].id) older_same_id = 1'b1;
      end
      foreach (bursts[active]) if (bursts[active].id == read_list[index].id) older_same_id = 1'b1;
      if (read_list[index].due <= cycle && !older_same_id) candidates.push_back(index);
      if (!reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return reorder ? candidates[$urandom_range(candidates.size()-1)] : candidates[0];
  endfunction

  // The data of a read is taken when its burst starts, so with stale_reads a read can pass a write whose
  // response is still pending.
  function automatic void start_read(int index);
    read_t request = read_list[index];
    line_t entry = read_line(request.line);
    burst_t burst;
    bit poisoned;
    read_list.delete(index);
    foreach (write_list[pending]) begin
      if (write_list[pending].line == request.line && !write_list[pending].applied) begin
        stale_served++;
        break;
      end
    end
    burst.id = request.id;
    burst.data = entry.data;
    burst.poison = entry.poison;
    burst.beat = 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      burst.resp[beat*2+:2] = chance(exokay_per_million) ? RESP_EXOKAY : RESP_OKAY;
      if (chance(read_error_per_million)) begin
        burst.resp[beat*2+:2] = $urandom_range(1) != 0 ? RESP_SLVERR : RESP_DECERR;
        burst.data[beat*BEAT_W+:BEAT_W] = '0;
      end
      if (chance(poison_per_million)) burst.poison[beat] = 1'b1;
    end
    if (burst.resp[1] || burst.resp[3]) read_errors++;
    if ((burst.resp[1] || burst.resp[3] || burst.poison != entry.poison) && !allow_errors)
      protocol_error("read error injected while errors are not allowed");
    poisoned_beats += longint'(burst.poison[0]) + longint'(burst.poison[1]);
    poisoned = burst.resp[1] || burst.resp[3] || burst.poison != 2'b00;
    reads++;
    check(kmr_ref_mem_read(SOCKET, longint'(request.line), burst.data, int'(poisoned)));
    bursts.push_back(burst);
  endfunction

  // payload stability while a valid waits for ready
  function automatic void check_stable();
    bit [63:0] aw_payload = {
      s_axi_awid, s_axi_awaddr, s_axi_awlen[0], s_axi_awsize, s_axi_awburst, s_axi_awuser, 3'b000
    };
    bit [BEAT_W+2:0] w_payload = {s_axi_wdata, s_axi_wlast, s_axi_wuser, 1'b0};
    bit [63:0] ar_payload = {
      s_axi_arid, s_axi_araddr, s_axi_arlen[0], s_axi_arsize, s_axi_arburst, 4'b0000
    };
    if (held_aw && (!s_axi_awvalid || aw_payload != held_aw_payload))
      protocol_error("AW changed while waiting for awready");
    if (held_w && (!s_axi_wvalid || w_payload != held_w_payload))
      protocol_error("W changed while waiting for wready");
    if (held_ar && (!s_axi_arvalid || ar_payload != held_ar_payload))
      protocol_error("AR changed while waiting for arready");
    held_aw = s_axi_awvalid && !s_axi_awready;
    held_w = s_axi_wvalid && !s_axi_wready;
    held_ar = s_axi_arvalid && !s_axi_arready;
    held_aw_payload = aw_payload;
    held_w_payload = w_payload;
    held_ar_payload = ar_payload;
  endfunction

  function automatic void clear();
    aw_queue.delete();
    w_queue.delete();
    write_list.delete();
    read_list.delete();
    bursts.delete();
    b_busy  = 1'b0;
    b_index = 0;
    r_busy  = 1'b0;
    held_aw = 1'b0;
    held_w  = 1'b0;
    held_ar = 1'b0;
  endfunction

  initial begin
    cycle = 0;
    clear();
  end

  always @(posedge clk) begin
    address_t address;
    beat_t beat;
    write_t write;
    read_t read;
    int index;
    int active;

    cycle++;
    if (rst) begin
      clear();
      s_axi_awready <= 1'b0;
      s_axi_wready <= 1'b0;
      s_axi_arready <= 1'b0;
      s_axi_bvalid <= 1'b0;
      s_axi_bid <= '0;
      s_axi_bresp <= RESP_OKAY;
      s_axi_rvalid <= 1'b0;
      s_axi_rid <= '0;
      s_axi_rdata <= '0;
      s_axi_rresp <= RESP_OKAY;
      s_axi_rlast <= 1'b0;
      s_axi_ruser <= 1'b0;
    end else begin
      check_stable();
      if (s_axi_bvalid && !s_axi_bready) protocol_error("bready low out of reset");
      if (s_axi_rvalid && !s_axi_rready) protocol_error("rready low out of reset");

      // write address and data
      if (s_axi_awvalid && s_axi_awready) begin
        address.id   = s_axi_awid;
        address.line = check_address("AW", s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst);
        address.user = s_axi_awuser;
        if (write_pending('0, address.id, 1'b1))
          protocol_error($sformatf("second write with id %h outstanding", address.id));
        aw_queue.push_back(address);
      end
      if (s_axi_wvalid && s_axi_wready) begin
        if (s_axi_wstrb != '1) protocol_error($sformatf("partial write strobe %h", s_axi_wstrb));
        beat.data = s_axi_wdata;
        beat.last = s_axi_wlast;
        beat.user = s_axi_wuser;
        w_queue.push_back(beat);
      end
      if (aw_queue.size() != 0 && w_queue.size() >= 2) begin
        address = aw_queue.pop_front();
        if (w_queue[0].last || !w_queue[1].last) protocol_error("wlast is not on the second beat");
        write.id = address.id;
        write.line = address.line;
        write.data = {w_queue[1].data, w_queue[0].data};
        write.poison = {w_queue[1].user, w_queue[0].user};
        write.applied = 1'b0;
        write.due = due_after(write_latency, write_jitter);
        if (address.user != |write.poison)
          protocol_error($sformatf(
                         "awuser %0d disagrees with the beat poison %b of line %h",
                         address.user,
                         write.poison,
                         address.line
                         ));
        void'(w_queue.pop_front());
        void'(w_queue.pop_front());
        write_list.push_back(write);
        writes++;
        if (write.poison != 2'b00) poisoned_writes++;
        if (write_list.size() > writes_max) writes_max = write_list.size();
        if (!stale_reads) apply(write_list.size() - 1);
      end

      // write response
      if (s_axi_bvalid && s_axi_bready) begin
        if (!write_list[b_index].applied) apply(b_index);
        write_list.delete(b_index);
        b_busy = 1'b0;
      end
      if (!b_busy) begin
        index = pick_write();
        if (index >= 0) begin
          b_busy = 1'b1;
          b_index = index;
          b_resp = chance(write_error_per_million) ? RESP_SLVERR :
              chance(exokay_per_million) ? RESP_EXOKAY : RESP_OKAY;
          if (b_resp == RESP_SLVERR) begin
            write_errors++;
            if (!allow_errors) protocol_error("write error injected while errors are not allowed");
          end
        end
      end
      s_axi_bvalid <= b_busy;
      s_axi_bid <= b_busy ? write_list[b_index].id : '0;
      s_axi_bresp <= b_busy ? b_resp : RESP_OKAY;

      // read address
      if (s_axi_arvalid && s_axi_arready) begin
        read.id   = s_axi_arid;
        read.line = check_address("AR", s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst);
        read.due  = due_after(read_latency, read_jitter);
        if (read_pending(read.id))
          protocol_error($sformatf("second read with id %h outstanding", read.id));
        if (check_read_after_write && write_pending(read.line, '0, 1'b0))
          protocol_error(
              $sformatf(
              "read of line %h issued before the write response of an earlier write", read.line));
        read_list.push_back(read);
        if (read_list.size() + bursts.size() > reads_max)
          reads_max = read_list.size() + bursts.size();
      end

      // read data, beats of up to interleave bursts mixed, each burst in order
      if (s_axi_rvalid && s_axi_rready) r_busy = 1'b0;
      while (bursts.size() < (interleave > 0 ? interleave : 1)) begin
        index = pick_read();
        if (index < 0) break;
        start_read(index);
      end
      if (!r_busy && bursts.size() != 0) begin
        active = $urandom_range(bursts.size() - 1);
        r_busy = 1'b1;
        s_axi_rid   <= bursts[active].id;
        s_axi_rdata <= bursts[active].data[bursts[active].beat*BEAT_W+:BEAT_W];
        s_axi_rresp <= bursts[active].resp[bursts[active].beat*2+:2];
        s_axi_rlast <= bursts[active].beat;
        s_axi_ruser <= bursts[active].poison[bursts[active].beat];
        if (bursts[active].beat) bursts.delete(active);
        else bursts[active].beat = 1'b1;
      end
      s_axi_rvalid  <= r_busy;

      // backpressure
      s_axi_awready <= $urandom_range(99) < ready_percent;
      s_axi_wready  <= $urandom_range(99) < ready_percent;
      s_axi_arready <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
