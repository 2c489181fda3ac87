// DMA testbench with shared-memory and network models
module tb_dma;
  import fm_pkg::*;

  localparam int CORES = 4;
  localparam int CLUSTER = 1;
  localparam int TCDM_BYTES = 128 * 1024;
  localparam int TCDM_WORDS = TCDM_BYTES / 4;

  // Address areas: sources are never written, destinations never read
  localparam logic [31:0] LOCAL_BASE = TCDM_BASE + CLUSTER * TCDM_CLUSTER_STRIDE;
  localparam logic [31:0] LOCAL_SRC = LOCAL_BASE;
  localparam logic [31:0] LOCAL_DST = LOCAL_BASE + 32'h8000;
  localparam logic [31:0] LOCAL_ERROR = LOCAL_BASE + 32'h7C00;
  localparam logic [31:0] REMOTE_SRC = TCDM_BASE + 2 * TCDM_CLUSTER_STRIDE;
  localparam logic [31:0] REMOTE_DST = REMOTE_SRC + 32'h8000;
  localparam logic [31:0] L2_SRC = L2_BASE;
  localparam logic [31:0] L2_DST = L2_BASE + 32'h1_0000;
  localparam logic [31:0] DRAM_SRC = DRAM_BASE;
  localparam logic [31:0] DRAM_DST = DRAM_BASE + 32'h1000_0000;
  localparam logic [31:0] ERROR_PAGE = DRAM_BASE + 32'h2000_0000;

  localparam logic [11:0] REG_SRC = 12'h00;
  localparam logic [11:0] REG_PUSH = 12'h24;
  localparam logic [11:0] REG_STATUS = 12'h28;
  localparam logic [11:0] REG_ABORT = 12'h2C;
  localparam logic [11:0] REG_DESC_STATUS = 12'h40;

  localparam int ST_PENDING = 0;
  localparam int ST_DONE = 1;
  localparam int ST_ERROR = 2;
  localparam int ST_ABORTED = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n;
  logic reg_valid;
  periph_req_t reg_req;
  logic reg_ready;
  logic reg_rsp_valid;
  dmem_rsp_t reg_rsp;
  logic [3:0] tcdm_req_valid;
  tcdm_req_t [3:0] tcdm_req;
  logic [3:0] tcdm_req_ready;
  logic [3:0] tcdm_rsp_valid;
  tcdm_rsp_t [3:0] tcdm_rsp;
  logic ni_req_valid;
  ni_burst_req_t ni_req;
  logic ni_req_ready;
  logic ni_wdata_valid;
  logic [FLIT_W-1:0] ni_wdata;
  logic ni_wdata_ready;
  logic ni_rsp_valid;
  ni_burst_rsp_t ni_rsp;
  logic done_event;
  logic queue_nonempty;
  logic busy;

  fm_dma #(
      .CORES     (CORES),
      .CLUSTERS  (LARGE_CLUSTERS),
      .TCDM_BYTES(TCDM_BYTES),
      .L2_BYTES  (LARGE_L2_BYTES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cluster_id    (2'(CLUSTER)),
      .i_reg_valid     (reg_valid),
      .i_reg_req       (reg_req),
      .o_reg_ready     (reg_ready),
      .o_reg_rsp_valid (reg_rsp_valid),
      .o_reg_rsp       (reg_rsp),
      .o_tcdm_req_valid(tcdm_req_valid),
      .o_tcdm_req      (tcdm_req),
      .i_tcdm_req_ready(tcdm_req_ready),
      .i_tcdm_rsp_valid(tcdm_rsp_valid),
      .i_tcdm_rsp      (tcdm_rsp),
      .o_ni_req_valid  (ni_req_valid),
      .o_ni_req        (ni_req),
      .i_ni_req_ready  (ni_req_ready),
      .o_ni_wdata_valid(ni_wdata_valid),
      .o_ni_wdata      (ni_wdata),
      .i_ni_wdata_ready(ni_wdata_ready),
      .i_ni_rsp_valid  (ni_rsp_valid),
      .i_ni_rsp        (ni_rsp),
      .o_done_event    (done_event),
      .o_queue_nonempty(queue_nonempty),
      .o_busy          (busy)
  );

  int cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int seed = 1;

  task automatic fail(string message);
    errors++;
    if (errors < 30) $display("[%0d] ERROR %s", cycle, message);
  endtask

  //--------------------------------------------------------------------------
  // Memory: every word starts as a hash of its address; destinations that a
  // test allows to change are listed, and any other write is an error
  //--------------------------------------------------------------------------
  logic [31:0] memory[int unsigned];
  bit writable[int unsigned];
  int generation = 0;

  function automatic logic [31:0] initial_word(logic [31:0] addr);
    logic [31:0] value;
    value = {addr[31:2], 2'b00} ^ 32'(generation * 32'h6A09_E667);
    value = (value ^ (value >> 15)) * 32'h2C1B_3C6D;
    return value ^ (value >> 12);
  endfunction

  function automatic logic [31:0] read_word(logic [31:0] addr);
    int unsigned key = addr >> 2;
    return memory.exists(key) ? memory[key] : initial_word(addr);
  endfunction

  task automatic write_word(logic [31:0] addr, logic [31:0] data);
    int unsigned key = addr >> 2;
    if (!writable.exists(key)) fail($sformatf("stray write to %h", addr));
    memory[key] = data;
  endtask

  function automatic bit error_address(logic [31:0] addr);
    return addr[31:12] == ERROR_PAGE[31:12] || addr[31:10] == LOCAL_ERROR[31:10];
  endfunction

  //--------------------------------------------------------------------------
  // Shared-memory model: random grants, response two cycles later
  //--------------------------------------------------------------------------
  int tcdm_ready_percent = 80;
  logic [3:0] tcdm_pipe_valid[2];
  tcdm_rsp_t [3:0] tcdm_pipe_rsp[2];

  always @(negedge clk) begin
    for (int port = 0; port < 4; port++) begin
      tcdm_req_ready[port] <= rst_n && ($urandom_range(99) < tcdm_ready_percent);
    end
    tcdm_rsp_valid <= tcdm_pipe_valid[1];
    tcdm_rsp <= tcdm_pipe_rsp[1];
  end

  always @(posedge clk) begin
    tcdm_pipe_valid[1] = tcdm_pipe_valid[0];
    tcdm_pipe_rsp[1]   = tcdm_pipe_rsp[0];
    tcdm_pipe_valid[0] = '0;
    tcdm_pipe_rsp[0]   = '0;
    if (rst_n) begin
      for (int port = 0; port < 4; port++) begin
        if (tcdm_req_valid[port] && tcdm_req_ready[port]) begin
          logic [31:0] addr;
          addr = tcdm_req[port].addr;
          tcdm_pipe_valid[0][port] = 1'b1;
          if (addr[31:24] != LOCAL_BASE[31:24] || addr[23:0] >= TCDM_BYTES || addr[1:0] != 0) begin
            fail($sformatf("shared-memory access outside the local memory %h", addr));
          end
          if (tcdm_req[port].be != 4'hF || tcdm_req[port].amo != AMO_NONE)
            fail("partial DMA access");
          if (error_address(addr)) begin
            tcdm_pipe_rsp[0][port].err = 1'b1;
          end else if (tcdm_req[port].we) begin
            write_word(addr, tcdm_req[port].wdata);
          end else begin
            tcdm_pipe_rsp[0][port].rdata = read_word(addr);
          end
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Network model: bursts answered after a random latency, reads in any order
  //--------------------------------------------------------------------------
  typedef struct {
    logic [4:0]        tag;
    bit                write;
    logic [31:0]       addr;
    int                beats;
    logic [3:0]        first_mask;
    logic [3:0]        last_mask;
    bit                err;
    bit                single_error;
    int                due;
    int                beat;
    logic [FLIT_W-1:0] data[16];
  } burst_t;

  burst_t reads[$];
  burst_t writes[$];
  burst_t write_rsps[$];
  int ni_min_latency = 4;
  int ni_max_latency = 40;
  int ni_ready_percent = 80;
  int wdata_ready_percent = 80;
  int ni_rsp_percent = 90;
  bit ni_interleave = 1;
  int outstanding = 0;
  int max_outstanding = 0;
  bit tag_busy[32];
  int ni_bursts = 0;

  always @(negedge clk) begin
    ni_req_ready   <= rst_n && ($urandom_range(99) < ni_ready_percent);
    ni_wdata_ready <= rst_n && ($urandom_range(99) < wdata_ready_percent);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      write_rsps.delete();
      outstanding = 0;
      for (int tag = 0; tag < 32; tag++) tag_busy[tag] = 0;
    end else begin
      if (ni_req_valid && ni_req_ready) begin
        burst_t burst;
        logic [31:0] last_byte;
        burst.tag = ni_req.tag;
        burst.write = ni_req.we;
        burst.addr = ni_req.addr;
        burst.beats = int'(ni_req.beats_m1) + 1;
        burst.first_mask = ni_req.first_mask;
        burst.last_mask = ni_req.last_mask;
        burst.err = 0;
        burst.beat = 0;
        burst.due = cycle + $urandom_range(ni_max_latency, ni_min_latency);
        last_byte = ni_req.addr + 32'(16 * burst.beats - 1);
        if (ni_req.addr[3:0] != 0)
          fail($sformatf("burst address %h not beat aligned", ni_req.addr));
        if (last_byte[31:12] != ni_req.addr[31:12])
          fail($sformatf("burst at %h crosses 4 KiB", ni_req.addr));
        if (ni_req.first_mask == 0 || ni_req.last_mask == 0) fail("empty burst mask");
        if (tag_busy[ni_req.tag]) fail($sformatf("tag %0d reused while outstanding", ni_req.tag));
        tag_busy[ni_req.tag] = 1;
        for (int beat = 0; beat < burst.beats; beat++) begin
          for (int word = 0; word < 4; word++) begin
            logic [31:0] addr;
            bit enabled;
            addr = ni_req.addr + 32'(16 * beat + 4 * word);
            enabled = (beat != 0 || ni_req.first_mask[word]) &&
                (beat != burst.beats - 1 || ni_req.last_mask[word]);
            if (enabled && error_address(addr)) burst.err = 1;
            if (enabled && addr[31:24] == LOCAL_BASE[31:24])
              fail("local address sent to the network");
            burst.data[beat][32*word+:32] = read_word(addr);
          end
        end
        burst.single_error = burst.err && $urandom_range(1) == 1;
        outstanding++;
        ni_bursts++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > 16) fail("more than 16 bursts outstanding");
        if (burst.write) writes.push_back(burst);
        else reads.push_back(burst);
      end

      // Write data goes to the oldest write that still needs beats
      if (ni_wdata_valid && ni_wdata_ready) begin
        if (writes.size() == 0) begin
          fail("write data without a write request");
        end else begin
          for (int word = 0; word < 4; word++) begin
            logic [31:0] addr;
            bit enabled;
            addr = writes[0].addr + 32'(16 * writes[0].beat + 4 * word);
            enabled = (writes[0].beat != 0 || writes[0].first_mask[word]) &&
                (writes[0].beat != writes[0].beats - 1 || writes[0].last_mask[word]);
            if (enabled && error_address(addr)) writes[0].err = 1;
            if (enabled && !error_address(addr)) write_word(addr, ni_wdata[32*word+:32]);
          end
          writes[0].beat++;
          if (writes[0].beat == writes[0].beats) begin
            burst_t done;
            done = writes.pop_front();
            done.due = cycle + $urandom_range(ni_max_latency, ni_min_latency);
            write_rsps.push_back(done);
          end
        end
      end
    end
  end

  // One response per cycle: a read beat or a write response, whichever is due
  always @(negedge clk) begin
    int due_reads [$];
    int due_writes[$];
    due_reads.delete();
    due_writes.delete();
    ni_rsp_valid <= 1'b0;
    ni_rsp <= '0;
    if (rst_n && $urandom_range(99) < ni_rsp_percent) begin
      for (int index = 0; index < reads.size(); index++) begin
        if (reads[index].due <= cycle) due_reads.push_back(index);
      end
      for (int index = 0; index < write_rsps.size(); index++) begin
        if (write_rsps[index].due <= cycle) due_writes.push_back(index);
      end
      if (due_writes.size() > 0 && (due_reads.size() == 0 || $urandom_range(3) == 0)) begin
        int pick;
        pick = due_writes[$urandom_range(due_writes.size()-1)];
        ni_rsp_valid <= 1'b1;
        ni_rsp.we <= 1'b1;
        ni_rsp.last <= 1'b1;
        ni_rsp.err <= write_rsps[pick].err;
        ni_rsp.tag <= write_rsps[pick].tag;
        tag_busy[write_rsps[pick].tag] = 0;
        write_rsps.delete(pick);
        outstanding--;
      end else if (due_reads.size() > 0) begin
        int pick;
        pick = due_reads[0];
        // Mostly finish the oldest started burst, sometimes interleave another
        if (ni_interleave && $urandom_range(7) == 0)
          pick = due_reads[$urandom_range(due_reads.size()-1)];
        ni_rsp_valid <= 1'b1;
        ni_rsp.we <= 1'b0;
        ni_rsp.tag <= reads[pick].tag;
        ni_rsp.err <= reads[pick].err;
        ni_rsp.data <= reads[pick].data[reads[pick].beat];
        if (reads[pick].single_error || reads[pick].beat == reads[pick].beats - 1) begin
          ni_rsp.last <= 1'b1;
          tag_busy[reads[pick].tag] = 0;
          reads.delete(pick);
          outstanding--;
        end else begin
          ni_rsp.last <= 1'b0;
          reads[pick].beat++;
        end
      end
    end
  end

  //--------------------------------------------------------------------------
  // Register access
  //--------------------------------------------------------------------------
  int done_events = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && done_event) done_events++;
  end

  // Offers one access from the next falling edge until it is accepted
  task automatic reg_offer(int core, logic [11:0] offset, logic we, logic [31:0] wdata);
    @(negedge clk);
    reg_valid <= 1'b1;
    reg_req.addr <= {4'h1, offset};
    reg_req.we <= we;
    reg_req.wdata <= wdata;
    reg_req.be <= 4'hF;
    reg_req.core <= 2'(core);
    do @(posedge clk); while (!reg_ready);
  endtask

  task automatic reg_access(int core, logic [11:0] offset, logic we, logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    reg_offer(core, offset, we, wdata);
    @(negedge clk);
    reg_valid <= 1'b0;
    while (!reg_rsp_valid) @(posedge clk);
    rdata = reg_rsp.rdata;
    err   = reg_rsp.err;
  endtask

  task automatic reg_write(int core, logic [11:0] offset, logic [31:0] wdata);
    logic [31:0] rdata;
    logic err;
    reg_access(core, offset, 1'b1, wdata, rdata, err);
    if (err) fail($sformatf("write to %h failed", offset));
  endtask

  task automatic reg_read(int core, logic [11:0] offset, output logic [31:0] rdata);
    logic err;
    reg_access(core, offset, 1'b0, 0, rdata, err);
    if (err) fail($sformatf("read of %h failed", offset));
  endtask

  //--------------------------------------------------------------------------
  // Descriptors and the reference copy
  //--------------------------------------------------------------------------
  typedef struct {
    logic [31:0] src;
    logic [31:0] dst;
    logic [31:0] length;
    logic [31:0] src_stride1;
    logic [31:0] dst_stride1;
    logic [31:0] count1;
    logic [31:0] src_stride2;
    logic [31:0] dst_stride2;
    logic [31:0] count2;
    int          expect_status;
    int          id;
    int          status;
  } desc_t;

  desc_t descs[$];
  int pushes = 0;
  logic [31:0] expected[int unsigned];

  function automatic bit valid_desc(desc_t desc);
    return desc.src[1:0] == 0 && desc.dst[1:0] == 0 && desc.length[1:0] == 0 &&
        desc.length >= 4 && desc.length <= 65532 && desc.src_stride1[1:0] == 0 &&
        desc.dst_stride1[1:0] == 0 && desc.src_stride2[1:0] == 0 &&
        desc.dst_stride2[1:0] == 0 && desc.count1 >= 1 && desc.count1 <= 65535 &&
        desc.count2 >= 1 && desc.count2 <= 65535;
  endfunction

  function automatic bit mapped(logic [31:0] addr);
    region_e region = region_of(addr, 3'(LARGE_CLUSTERS), 24'(TCDM_BYTES), 24'(LARGE_L2_BYTES));
    return region inside {REGION_TCDM, REGION_L2, REGION_DRAM};
  endfunction

  // Destination words become writable, and the expected copy is built
  task automatic plan(ref desc_t desc);
    bit bad = 0;
    if (!valid_desc(desc)) begin
      desc.expect_status = ST_ERROR;
      return;
    end
    for (int plane = 0; plane < desc.count2; plane++) begin
      for (int row = 0; row < desc.count1; row++) begin
        for (int offset = 0; offset < desc.length; offset += 4) begin
          logic [31:0] src;
          logic [31:0] dst;
          src = desc.src + plane * desc.src_stride2 + row * desc.src_stride1 + offset;
          dst = desc.dst + plane * desc.dst_stride2 + row * desc.dst_stride1 + offset;
          if (!mapped(src) || !mapped(dst) || error_address(src) || error_address(dst)) bad = 1;
          writable[dst>>2] = 1;
          expected[dst>>2] = read_word(src);
        end
      end
    end
    desc.expect_status = bad ? ST_ERROR : ST_DONE;
  endtask

  task automatic forget(desc_t desc);
    if (!valid_desc(desc)) return;
    for (int plane = 0; plane < desc.count2; plane++) begin
      for (int row = 0; row < desc.count1; row++) begin
        for (int offset = 0; offset < desc.length; offset += 4) begin
          logic [31:0] dst;
          dst = desc.dst + plane * desc.dst_stride2 + row * desc.dst_stride1 + offset;
          expected.delete(dst >> 2);
        end
      end
    end
  endtask

  // Destination allocation per area
  logic [31:0] area_next[4];
  logic [31:0] area_end [4];

  function automatic logic [31:0] src_area(int kind);
    case (kind)
      0: return LOCAL_SRC;
      1: return REMOTE_SRC;
      2: return L2_SRC;
      default: return DRAM_SRC;
    endcase
  endfunction

  task automatic reset_areas();
    area_next[0] = LOCAL_DST;
    area_end[0]  = LOCAL_BASE + TCDM_BYTES;
    area_next[1] = REMOTE_DST;
    area_end[1]  = REMOTE_SRC + TCDM_BYTES;
    area_next[2] = L2_DST;
    area_end[2]  = L2_BASE + LARGE_L2_BYTES;
    area_next[3] = DRAM_DST;
    area_end[3]  = DRAM_DST + 32'h0100_0000;
    memory.delete();
    writable.delete();
    expected.delete();
    generation++;
  endtask

  function automatic int random_length(int max_bytes);
    int pick = $urandom_range(9);
    if (pick < 4) return 4 * $urandom_range(1, 24);
    if (pick < 8) return 4 * $urandom_range(25, 200);
    return 4 * $urandom_range(200, max_bytes / 4);
  endfunction

  // A random descriptor with its destination fresh in the chosen area
  task automatic make_desc(output desc_t desc, input int src_kind, input int dst_kind,
                           input int dims, input int max_bytes, input int fixed_length = 0);
    int length = (fixed_length != 0) ? fixed_length : random_length(max_bytes);
    int count1 = (dims >= 2) ? $urandom_range(1, 4) : 1;
    int count2 = (dims >= 3) ? $urandom_range(1, 3) : 1;
    int src_pad = 4 * $urandom_range(0, 6);
    int dst_pad = 4 * $urandom_range(0, 6);
    int src_stride1 = length + src_pad;
    int dst_stride1 = length + dst_pad;
    int src_stride2;
    int dst_stride2;
    int dst_span;
    int src_span;
    logic [31:0] dst_base;
    if ($urandom_range(3) == 0) src_stride1 = -src_stride1;
    if ($urandom_range(5) == 0) src_stride1 = 0;
    if ($urandom_range(3) == 0) dst_stride1 = -dst_stride1;
    src_stride2 = (count1 + 1) * (length + src_pad) * (($urandom_range(3) == 0) ? -1 : 1);
    dst_stride2 = count1 * (length + dst_pad) + 4 * $urandom_range(0, 4);
    if ($urandom_range(3) == 0) dst_stride2 = -dst_stride2;
    src_span = (count2 + 1) * (count1 + 1) * (length + src_pad) * 2;
    if (src_span > 32'h7000) begin
      if (src_stride1 < 0) src_stride1 = -src_stride1;
      if (src_stride2 < 0) src_stride2 = -src_stride2;
    end
    dst_span = count2 * (count1 * (length + dst_pad) + 16) + length;
    desc.length = length;
    desc.count1 = count1;
    desc.count2 = count2;
    desc.src_stride1 = src_stride1;
    desc.dst_stride1 = dst_stride1;
    desc.src_stride2 = src_stride2;
    desc.dst_stride2 = dst_stride2;
    // Sources start in the middle of their area so negative strides stay inside
    desc.src = src_area(src_kind) + 32'h4000 - 32'(src_span / 2) + 4 * $urandom_range(0, 15);
    if (src_span > 32'h7000) desc.src = src_area(src_kind) + 4 * $urandom_range(0, 15);
    dst_base = area_next[dst_kind] + 4 * $urandom_range(0, 15);
    if (dst_base + 32'(dst_span) + 64 > area_end[dst_kind]) begin
      desc.dst = 0;
      desc.length = 0;
      return;
    end
    area_next[dst_kind] = dst_base + 32'(dst_span) + 64;
    desc.dst = dst_base;
    if (dst_stride1 < 0) desc.dst = desc.dst + 32'((count1 - 1) * (length + dst_pad));
    if (dst_stride2 < 0) desc.dst = desc.dst - 32'((count2 - 1) * dst_stride2);
  endtask

  task automatic push_desc(ref desc_t desc, input int core, input bit retry = 1);
    logic [31:0] rdata;
    logic err;
    reg_write(core, REG_SRC + 12'h00, desc.src);
    reg_write(core, REG_SRC + 12'h04, desc.dst);
    reg_write(core, REG_SRC + 12'h08, desc.length);
    reg_write(core, REG_SRC + 12'h0C, desc.src_stride1);
    reg_write(core, REG_SRC + 12'h10, desc.dst_stride1);
    reg_write(core, REG_SRC + 12'h14, desc.count1);
    reg_write(core, REG_SRC + 12'h18, desc.src_stride2);
    reg_write(core, REG_SRC + 12'h1C, desc.dst_stride2);
    reg_write(core, REG_SRC + 12'h20, desc.count2);
    forever begin
      reg_read(core, REG_PUSH, rdata);
      if (rdata != 32'hFFFF_FFFF || !retry) break;
      repeat ($urandom_range(20, 5)) @(posedge clk);
    end
    desc.id = (rdata == 32'hFFFF_FFFF) ? -1 : int'(rdata);
    desc.status = -1;
    if (desc.id >= 0) begin
      if (desc.id != pushes % 8)
        fail($sformatf("push returned ID %0d, expected %0d", desc.id, pushes % 8));
      pushes++;
    end
  endtask

  // Statuses are read before an ID is reused, so every descriptor gets its own
  task automatic collect_status(int id);
    logic [31:0] rdata;
    foreach (descs[index]) begin
      if (descs[index].id == id && descs[index].status < 0) begin
        reg_read(0, REG_DESC_STATUS + 12'(4 * id), rdata);
        if (rdata != ST_PENDING) descs[index].status = int'(rdata);
      end
    end
  endtask

  task automatic submit(ref desc_t desc, input int core);
    logic [31:0] rdata;
    int next_id;
    // Wait for room, then record the old status of the ID that the push reuses
    for (int tries = 0;; tries++) begin
      reg_read(core, REG_STATUS, rdata);
      if (rdata[3:0] < 8) break;
      if (tries == 20000) begin
        fail("queue stays full");
        show_state();
      end
      repeat (10) @(posedge clk);
    end
    next_id = pushes % 8;
    collect_status(next_id);
    push_desc(desc, core);
    descs.push_back(desc);
  endtask

  task automatic show_state();
    $display(
        "  writer %0d slot %0d next %0d pending %0d slots %0d issue_pending %0d active %b rows_free %0d stage %0d/%0d pend %0d",
        u_dut.u_writer.writer_r, u_dut.u_writer.write_slot_r, u_dut.next_slot_index,
        u_dut.u_writer.write_pending_r, u_dut.u_issuer.slots_in_use_r,
        u_dut.u_queue.issue_pending_r, u_dut.u_issuer.active_r, u_dut.u_issuer.rows_free_r,
        u_dut.u_writer.stage_slot_r, u_dut.u_writer.stage_row_r, u_dut.u_writer.stage_pending_r);
    $display("  head %0d issue %0d tail %0d count %0d issue_done %b inflight %p",
             u_dut.u_queue.head_r, u_dut.u_queue.issue_r, u_dut.u_queue.tail_r,
             u_dut.u_queue.count_r, u_dut.u_queue.issue_done_r, u_dut.u_queue.inflight_r);
    $display(
        "  used %b read_done %b read_err %b write_done %b requested %b reads %0d writes %0d rsps %0d",
        u_dut.slot_used_r, u_dut.read_done_r, u_dut.read_error_r, u_dut.write_done_r,
        u_dut.requested, reads.size(), writes.size(), write_rsps.size());
    $display("  out count %0d local %b tcdm job valid %b active %b", u_dut.u_writer.out_count,
             u_dut.u_writer.out_row.local_dst, u_dut.u_tcdm.job_valid, u_dut.u_tcdm.wr_active_r);
    $display("  write slot %p pass %b drop %b neg %b rot %0d beats_sent %0d shifted %0d taken %0d",
             u_dut.u_writer.write_slot, u_dut.u_writer.write_pass_r, u_dut.u_writer.write_drop_r,
             u_dut.u_writer.write_negative_r, u_dut.u_writer.write_rotate_r,
             u_dut.u_writer.beats_sent_r, u_dut.u_writer.shifted_r, u_dut.u_writer.rows_taken_r);
    if (writes.size() > 0)
      $display(
          "  model write %h beats %0d got %0d", writes[0].addr, writes[0].beats, writes[0].beat
      );
  endtask

  task automatic wait_idle(int limit = 200000);
    logic [31:0] rdata;
    int waited = 0;
    do begin
      repeat (20) @(posedge clk);
      waited += 20;
    end while ((busy || queue_nonempty) && waited < limit);
    if (busy || queue_nonempty) begin
      fail("DMA did not go idle");
      show_state();
    end
    reg_read(1, REG_STATUS, rdata);
    if (rdata[3:0] != 0 || rdata[8]) fail($sformatf("status %h while idle", rdata));
    if (outstanding != 0) fail("network bursts outstanding while the DMA is idle");
    for (int id = 0; id < 8; id++) collect_status(id);
  endtask

  // Compare statuses and every destination word
  task automatic check_results(bit allow_abort);
    int done = 0;
    bit aborted_seen = 0;
    foreach (descs[index]) begin
      int status = descs[index].status;
      if (status == ST_DONE) done++;
      if (status < 0) fail($sformatf("descriptor %0d has no final status", index));
      else if (allow_abort && status == ST_ABORTED) aborted_seen = 1;
      else if (aborted_seen && allow_abort)
        fail($sformatf("descriptor %0d completed after an abort", index));
      else if (status != descs[index].expect_status) begin
        fail($sformatf(
             "descriptor %0d (src %h dst %h len %0d) status %0d expected %0d",
             index,
             descs[index].src,
             descs[index].dst,
             descs[index].length,
             status,
             descs[index].expect_status
             ));
      end
      if (status != ST_DONE) forget(descs[index]);
    end
    foreach (expected[key]) begin
      logic [31:0] actual;
      actual = memory.exists(key) ? memory[key] : initial_word(32'(key) << 2);
      if (actual != expected[key]) begin
        fail($sformatf("word %h is %h, expected %h", 32'(key) << 2, actual, expected[key]));
      end
    end
  endtask

  task automatic finish_test(string name, int errors_at_start);
    if (errors == errors_at_start) begin
      passed++;
      $display("[%0d] PASS %s", cycle, name);
    end else begin
      failed++;
      $display("[%0d] FAIL %s", cycle, name);
    end
  endtask

  task automatic start_round();
    descs.delete();
    reset_areas();
  endtask

  //--------------------------------------------------------------------------
  // Scenarios
  //--------------------------------------------------------------------------
  task automatic test_mixed(string name, int count, int dims, int max_bytes, int error_percent);
    int errors_at_start = errors;
    start_round();
    for (int index = 0; index < count; index++) begin
      desc_t desc;
      int src_kind = $urandom_range(3);
      int dst_kind = $urandom_range(3);
      make_desc(desc, src_kind, dst_kind, $urandom_range(1, dims), max_bytes);
      if (desc.length == 0) continue;
      if ($urandom_range(99) < error_percent) begin
        case ($urandom_range(
            4
        ))
          0: desc.src = ERROR_PAGE + 4 * $urandom_range(0, 60);
          1: desc.dst = ERROR_PAGE + 4 * $urandom_range(0, 60);
          2: desc.src = LOCAL_ERROR + 4 * $urandom_range(0, 60);
          3: desc.src[1:0] = 2'b10;
          default: desc.count1 = 0;
        endcase
      end
      plan(desc);
      submit(desc, $urandom_range(CORES - 1));
    end
    wait_idle();
    check_results(0);
    finish_test(name, errors_at_start);
  endtask

  task automatic test_directed();
    int errors_at_start = errors;
    desc_t desc;
    start_round();
    // One word, one full 4 KiB page, a page crossing and every beat offset pair
    for (int src_kind = 0; src_kind < 4; src_kind++) begin
      for (int dst_kind = 0; dst_kind < 4; dst_kind++) begin
        for (int offsets = 0; offsets < 4; offsets++) begin
          make_desc(desc, src_kind, dst_kind, 1, 64, 4 * $urandom_range(1, 90));
          desc.src = src_area(src_kind) + 32'h0FF0 + 4 * offsets;
          desc.dst = {desc.dst[31:4], 4'h0} + 32'(4 * ((offsets + src_kind) % 4));
          plan(desc);
          submit(desc, offsets);
        end
      end
    end
    make_desc(desc, 3, 0, 1, 64, 4096);
    desc.src = DRAM_SRC;
    plan(desc);
    submit(desc, 0);
    make_desc(desc, 0, 3, 1, 64, 4160);
    desc.src = LOCAL_SRC + 32'h100;
    desc.dst = DRAM_DST + 32'h8_0FE4;
    plan(desc);
    submit(desc, 1);
    // Unmapped and peripheral addresses, length limits and zero counts
    desc.src = PERIPH_BASE;
    desc.dst = DRAM_DST;
    desc.length = 16;
    desc.count1 = 1;
    desc.count2 = 1;
    plan(desc);
    submit(desc, 2);
    desc.src = DRAM_SRC;
    desc.dst = 32'h0000_1000;
    plan(desc);
    submit(desc, 2);
    desc.dst = DRAM_DST + 32'h9_0000;
    desc.length = 65536;
    plan(desc);
    submit(desc, 3);
    desc.length = 8;
    desc.count2 = 0;
    plan(desc);
    submit(desc, 3);
    wait_idle();
    check_results(0);
    finish_test("directed offsets, pages and invalid descriptors", errors_at_start);
  endtask

  task automatic test_full_queue();
    int errors_at_start = errors;
    desc_t desc;
    desc_t extra;
    start_round();
    ni_min_latency = 150;
    ni_max_latency = 200;
    for (int index = 0; index < 8; index++) begin
      make_desc(desc, 3, 0, 1, 64, 1024);
      plan(desc);
      collect_status(pushes % 8);
      push_desc(desc, index % CORES, 0);
      if (desc.id < 0) fail($sformatf("push %0d refused", index));
      descs.push_back(desc);
    end
    make_desc(extra, 3, 0, 1, 64, 64);
    push_desc(extra, 2, 0);
    if (extra.id != -1) fail("ninth push was accepted");
    ni_min_latency = 4;
    ni_max_latency = 40;
    plan(extra);
    submit(extra, 2);
    wait_idle();
    check_results(0);
    if (done_events == 0) fail("no completion events");
    finish_test("full queue", errors_at_start);
  endtask

  task automatic test_abort();
    int errors_at_start = errors;
    logic [31:0] rdata;
    desc_t desc;
    start_round();
    ni_min_latency = 60;
    ni_max_latency = 120;
    for (int index = 0; index < 6; index++) begin
      make_desc(desc, index % 2 == 0 ? 3 : 0, index % 2 == 0 ? 0 : 3, 1, 64, 2048);
      plan(desc);
      submit(desc, index % CORES);
    end
    repeat (150) @(posedge clk);
    if (u_dut.u_issuer.slots_in_use_r == 0) fail("no bursts in flight at the abort");
    reg_write(3, REG_ABORT, 32'h1);
    reg_read(0, REG_STATUS, rdata);
    push_desc(desc, 1, 0);
    if (desc.id != -1) fail("push accepted during an abort");
    ni_min_latency = 4;
    ni_max_latency = 40;
    wait_idle();
    check_results(1);
    begin
      int aborted = 0;
      foreach (descs[index]) if (descs[index].status == ST_ABORTED) aborted++;
      if (aborted == 0) fail("abort completed nothing as aborted");
    end
    // The engine works normally after an abort
    descs.delete();
    for (int index = 0; index < 4; index++) begin
      make_desc(desc, index, 3 - index, 3, 600);
      if (desc.length == 0) continue;
      plan(desc);
      submit(desc, index);
    end
    wait_idle();
    check_results(0);
    finish_test("abort with bursts in flight", errors_at_start);
  endtask

  task automatic test_reset();
    int errors_at_start = errors;
    desc_t desc;
    start_round();
    for (int index = 0; index < 5; index++) begin
      make_desc(desc, index % 4, (index + 1) % 4, 2, 2000);
      if (desc.length == 0) continue;
      plan(desc);
      submit(desc, index % CORES);
    end
    repeat ($urandom_range(200, 60)) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    pushes = 0;
    // Register access in the first cycle after reset
    reg_valid = 1'b1;
    reg_req.addr = {4'h1, REG_STATUS};
    reg_req.we = 1'b0;
    reg_req.core = 2'd2;
    @(posedge clk);
    if (!reg_ready) fail("register not accepted in the first cycle after reset");
    @(negedge clk);
    reg_valid = 1'b0;
    @(posedge clk);
    if (!reg_rsp_valid || reg_rsp.rdata != 0) fail("status after reset not idle");
    start_round();
    for (int index = 0; index < 6; index++) begin
      make_desc(desc, (index + 2) % 4, index % 4, 3, 800);
      if (desc.length == 0) continue;
      plan(desc);
      submit(desc, index % CORES);
    end
    wait_idle();
    check_results(0);
    finish_test("reset in the middle of traffic", errors_at_start);
  endtask

  int first_beat;
  int last_beat;

  // Network data beats in either direction bound the steady-state window
  always @(posedge clk) begin
    if ((ni_rsp_valid && !ni_rsp.we) || (ni_wdata_valid && ni_wdata_ready)) begin
      if (first_beat < 0) first_beat = cycle;
      last_beat = cycle;
    end
  end

  task automatic measure(string name, int src_kind, int dst_kind, int length, output real rate);
    desc_t desc;
    int start;
    int events;
    start_round();
    ni_min_latency = 200;
    ni_max_latency = 200;
    ni_ready_percent = 100;
    wdata_ready_percent = 100;
    ni_rsp_percent = 100;
    ni_interleave = 0;
    tcdm_ready_percent = 100;
    make_desc(desc, src_kind, dst_kind, 1, 64, length);
    desc.src = src_area(src_kind);
    desc.dst = (dst_kind == 0) ? LOCAL_DST : DRAM_DST;
    plan(desc);
    events = done_events;
    submit(desc, 0);
    start = cycle;
    first_beat = -1;
    while (done_events == events) @(posedge clk);
    rate = real'(length) / real'(last_beat - first_beat + 1);
    $display(
        "[%0d] %s: %0d bytes, %0d cycles from push to completion, %0d cycles of network data, %0.2f bytes per cycle",
        cycle, name, length, cycle - start, last_beat - first_beat + 1, rate);
    wait_idle();
    check_results(0);
    ni_min_latency = 4;
    ni_max_latency = 40;
    ni_ready_percent = 80;
    wdata_ready_percent = 80;
    ni_rsp_percent = 90;
    ni_interleave = 1;
    tcdm_ready_percent = 80;
  endtask

  task automatic test_throughput();
    int  errors_at_start = errors;
    real rate;
    measure("DRAM to shared memory", 3, 0, 32768, rate);
    if (rate < 15.0) fail("DRAM to shared memory below 15 bytes per cycle");
    measure("shared memory to DRAM", 0, 3, 31744, rate);
    if (rate < 15.0) fail("shared memory to DRAM below 15 bytes per cycle");
    finish_test("throughput with 200-cycle latency", errors_at_start);
  endtask

  // A STATUS read in the cycle after another core's register access, on an
  // idle DMA, must read zero: that access's response is no DMA work.
  task automatic test_status_after_access();
    int errors_at_start = errors;
    reg_offer(0, REG_SRC, 1'b1, '0);
    reg_offer(CORES - 1, REG_STATUS, 1'b0, '0);
    @(negedge clk);
    reg_valid <= 1'b0;
    if (!reg_rsp_valid) fail("no response to the STATUS read");
    else if (reg_rsp.rdata != 0) fail($sformatf("STATUS %h after an access on an idle DMA", reg_rsp.rdata));
    finish_test("STATUS after another core's access", errors_at_start);
  endtask

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else void'($urandom(seed));
    rst_n = 1'b0;
    reg_valid = 1'b0;
    reg_req = '0;
    ni_rsp_valid = 1'b0;
    ni_rsp = '0;
    tcdm_rsp_valid = '0;
    tcdm_rsp = '0;
    for (int stage = 0; stage < 2; stage++) begin
      tcdm_pipe_valid[stage] = '0;
      tcdm_pipe_rsp[stage]   = '0;
    end
    repeat (16) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_directed();
    test_mixed("1D transfers", 24, 1, 6000, 0);
    test_mixed("2D and 3D transfers", 24, 3, 1200, 0);
    test_mixed("transfers with errors", 30, 3, 800, 20);
    test_full_queue();
    test_abort();
    test_reset();
    test_throughput();
    test_status_after_access();

    $display("max network bursts outstanding %0d", max_outstanding);
    $display("dma: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "dma: failures");
    $finish;
  end

  initial begin
    #20_000_000;
    $display("dma: %0d passed, %0d failed (watchdog)", passed, failed + 1);
    $fatal(1, "dma: watchdog time-out");
  end

endmodule
