// AXI4 memory model: out-of-order completion, long latencies, random stalls
//
// A read takes its data when its address is accepted and a write lands when
// its response is sent, which is as late as AXI allows, so any missing order
// between reads and writes shows up. Addresses in SLVERR_BASE..+4 KiB answer SLVERR and in DECERR_BASE..+4 KiB
// answer DECERR, and neither is ever written. Words never written read as a
// hash of their address.
module tb_axi_memory #(
    parameter int MAX_LATENCY = 250,
    parameter logic [31:0] SLVERR_BASE = 32'h9000_0000,
    parameter logic [31:0] DECERR_BASE = 32'h9000_1000
) (
    input logic clk,
    input logic rst_n,
    input int   i_stall_percent,
    input bit   i_hold_okay_writes,

    input  logic [  3:0] i_awid,
    input  logic [ 31:0] i_awaddr,
    input  logic [  7:0] i_awlen,
    input  logic [  2:0] i_awsize,
    input  logic         i_awvalid,
    output logic         o_awready,
    input  logic [127:0] i_wdata,
    input  logic [ 15:0] i_wstrb,
    input  logic         i_wlast,
    input  logic         i_wvalid,
    output logic         o_wready,
    output logic [  3:0] o_bid,
    output logic [  1:0] o_bresp,
    output logic         o_bvalid,
    input  logic         i_bready,
    input  logic [  3:0] i_arid,
    input  logic [ 31:0] i_araddr,
    input  logic [  7:0] i_arlen,
    input  logic [  2:0] i_arsize,
    input  logic         i_arvalid,
    output logic         o_arready,
    output logic [  3:0] o_rid,
    output logic [127:0] o_rdata,
    output logic [  1:0] o_rresp,
    output logic         o_rlast,
    output logic         o_rvalid,
    input  logic         i_rready,

    output int o_errors
);

  typedef struct {
    logic [3:0]   id;
    logic [31:0]  addr;
    int           beats;
    int           sent;
    logic [2:0]   size;
    int           due;
    logic [127:0] data[16];
    logic [15:0]  strb[16];
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } w_beat_t;

  logic [31:0] memory[logic [29:0]];
  w_beat_t w_beats[$];
  burst_t write_queue[$];
  burst_t b_pending[$];
  burst_t r_pending[$];
  int cycle;
  int errors;
  int w_beat;

  assign o_errors = errors;

  function automatic logic [31:0] initial_word(logic [29:0] word);
    return {word[13:0], 2'b01, word[15:0]} ^ 32'hC3A5_0F1E;
  endfunction

  function automatic logic [31:0] read_word(logic [29:0] word);
    return memory.exists(word) ? memory[word] : initial_word(word);
  endfunction

  function automatic logic [1:0] response_of(logic [31:0] addr);
    if (addr[31:12] == SLVERR_BASE[31:12]) return 2'b10;
    if (addr[31:12] == DECERR_BASE[31:12]) return 2'b11;
    return 2'b00;
  endfunction

  function automatic logic [31:0] beat_addr(burst_t burst, int beat);
    return burst.addr + 32'(beat) * (32'd1 << burst.size);
  endfunction

  function automatic void commit(burst_t burst);
    for (int beat = 0; beat < burst.beats; beat++) begin
      logic [31:0] addr;
      addr = beat_addr(burst, beat);
      if (response_of(addr) == 2'b00) begin
        for (int w = 0; w < 4; w++) begin
          logic [29:0] word;
          logic [31:0] value;
          word  = {addr[31:4], 2'(w)};
          value = read_word(word);
          for (int b = 0; b < 4; b++) begin
            if (burst.strb[beat][4*w+b]) value[8*b+:8] = burst.data[beat][32*w+8*b+:8];
          end
          if (burst.strb[beat][4*w+:4] != '0) memory[word] = value;
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid <= 1'b0;
      o_rvalid <= 1'b0;
      write_queue.delete();
      w_beats.delete();
      b_pending.delete();
      r_pending.delete();
      w_beat = 0;
    end else begin
      cycle <= cycle + 1;

      // Address channels
      if (i_awvalid && o_awready) begin
        burst_t burst;
        burst.id = i_awid;
        burst.addr = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.sent = 0;
        burst.size = i_awsize;
        burst.due = 0;
        if (i_awaddr[11:0] + (int'(i_awlen) + 1) * (1 << i_awsize) > 4096) begin
          $display("%m: write burst crosses 4 KiB at %h", i_awaddr);
          errors++;
        end
        write_queue.push_back(burst);
      end
      if (i_arvalid && o_arready) begin
        burst_t burst;
        burst.id = i_arid;
        burst.addr = i_araddr;
        burst.beats = int'(i_arlen) + 1;
        burst.sent = 0;
        burst.size = i_arsize;
        burst.due = cycle + 1 + int'($urandom_range(MAX_LATENCY));
        for (int beat = 0; beat < burst.beats; beat++) begin
          logic [31:0] addr;
          addr = beat_addr(burst, beat);
          for (int w = 0; w < 4; w++) burst.data[beat][32*w+:32] = read_word({addr[31:4], 2'(w)});
        end
        foreach (r_pending[i]) begin
          if (r_pending[i].id == i_arid) begin
            $display("%m: read ID %0d reused while outstanding", i_arid);
            errors++;
          end
        end
        r_pending.push_back(burst);
      end

      // Write data, in AW order. Data may arrive ahead of its address.
      if (i_wvalid && o_wready) begin
        w_beats.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast});
      end
      while (w_beats.size() != 0 && write_queue.size() != 0) begin
        logic [31:0] addr;
        w_beat_t beat;
        beat = w_beats.pop_front();
        addr = beat_addr(write_queue[0], w_beat);
        write_queue[0].data[w_beat] = beat.data;
        write_queue[0].strb[w_beat] = beat.strb;
        if (write_queue[0].size == 3'd2 && (beat.strb & ~(16'hF << (4 * addr[3:2]))) != '0) begin
          $display("%m: narrow write strobes outside its word");
          errors++;
        end
        w_beat++;
        if (beat.last != (w_beat == write_queue[0].beats)) begin
          $display("%m: WLAST misplaced");
          errors++;
        end
        if (w_beat == write_queue[0].beats) begin
          burst_t done;
          done = write_queue.pop_front();
          done.due = cycle + 1 + int'($urandom_range(MAX_LATENCY));
          b_pending.push_back(done);
          w_beat = 0;
        end
      end

      // Write responses, any ready ID first
      if (!o_bvalid || i_bready) begin
        int ready[$];
        ready.delete();
        o_bvalid <= 1'b0;
        foreach (b_pending[i]) begin
          if (b_pending[i].due <= cycle && !(i_hold_okay_writes && response_of(
                  b_pending[i].addr
              ) == 2'b00)) begin
            ready.push_back(i);
          end
        end
        if (ready.size() != 0) begin
          int pick;
          pick = ready[$urandom_range(ready.size()-1)];
          o_bvalid <= 1'b1;
          o_bid <= b_pending[pick].id;
          o_bresp <= response_of(b_pending[pick].addr);
          commit(b_pending[pick]);
          b_pending.delete(pick);
        end
      end

      // Read data, interleaved across IDs
      if (!o_rvalid || i_rready) begin
        int ready[$];
        ready.delete();
        o_rvalid <= 1'b0;
        foreach (r_pending[i]) if (r_pending[i].due <= cycle) ready.push_back(i);
        if (ready.size() != 0 && int'($urandom_range(99)) >= i_stall_percent / 2) begin
          int pick;
          logic [31:0] addr;
          pick = ready[$urandom_range(ready.size()-1)];
          addr = beat_addr(r_pending[pick], r_pending[pick].sent);
          o_rvalid <= 1'b1;
          o_rid <= r_pending[pick].id;
          o_rdata <= r_pending[pick].data[r_pending[pick].sent];
          o_rresp <= response_of(addr);
          r_pending[pick].sent++;
          o_rlast <= (r_pending[pick].sent == r_pending[pick].beats);
          if (r_pending[pick].sent == r_pending[pick].beats) r_pending.delete(pick);
        end
      end

      o_awready <= int'($urandom_range(99)) >= i_stall_percent;
      o_wready  <= int'($urandom_range(99)) >= i_stall_percent;
      o_arready <= int'($urandom_range(99)) >= i_stall_percent;
    end
  end

  initial errors = 0;

endmodule
