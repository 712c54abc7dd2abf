// Every task and function is kept out of line, and Verilator reports each one that uses a
// module variable as IMPURE. They run only from initial and clocked processes, so the warning
// is waived here.
// verilator lint_off IMPURE
module bt_axi_mem_bfm
  import bt_pkg::*;
  import bt_ref_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic l2_ready,

    input  logic                awvalid,
    output logic                awready,
    input  logic [AXI_ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic [         3:0] awcache,
    input  logic [         2:0] awprot,

    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [          31:0] wstrb,
    input  logic                  wlast,
    input  logic [           0:0] wuser,

    output logic                bvalid,
    input  logic                bready,
    output logic [AXI_ID_W-1:0] bid,
    output logic [         1:0] bresp,

    input  logic                arvalid,
    output logic                arready,
    input  logic [AXI_ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic [         3:0] arcache,
    input  logic [         2:0] arprot,

    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // KNOBS
  int latency;
  int backpressure;
  bit interleave;  // R beats of up to four reads interleaved, with idle cycles inside bursts

  initial begin
    if (!$value$plusargs("MEM_LATENCY=%d", latency)) latency = 60;
    if (!$value$plusargs("AXI_BP=%d", backpressure)) backpressure = 0;
    interleave = $test$plusargs("AXI_R_INTERLEAVE");
  end

  // STORAGE, kept across reset
  line_data_t mem       [line_t];
  bit         mem_poison[line_t];

  function automatic line_data_t peek(input line_t line);
    /*verilator no_inline_task*/
    return mem.exists(line) ? mem[line] : mem_init(line);
  endfunction

  function automatic void inject_read_error(input line_t line);
    /*verilator no_inline_task*/
    read_error_line[line] = 1;
  endfunction

  function automatic void inject_write_error(input line_t line);
    /*verilator no_inline_task*/
    write_error_line[line] = 1;
  endfunction

  // TRANSACTIONS IN FLIGHT
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    longint              ready_cycle;
  } read_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
  } write_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_t               line;
    longint              ready_cycle;
    bit                  error;
  } write_rsp_t;

  read_t                              reads       [     $];
  write_t                             writes      [     $];
  write_rsp_t                         write_rsps  [     $];
  int                                 aw_pending  [line_t];  // AW accepted, B not yet taken

  typedef struct {
    read_t      read;
    line_data_t data;
    int         beat;
  } active_read_t;

  localparam int ActiveReads = 4;

  active_read_t                       active      [     $];
  int                                 r_slot;
  longint                             interleaved_beats = 0;  // beats sent inside another burst

  int                                 r_beat;
  bit                                 r_busy;
  read_t                              r_current;
  line_data_t                         r_line;
  bit                                 b_busy;
  int                                 b_index;
  int                                 w_beat;
  line_data_t                         w_line;
  bit                                 w_poison;

  bit                                 ar_stalled;
  logic        [AXI_ID_W+ADDR_W+19:0] ar_held;
  bit                                 aw_stalled;
  logic        [AXI_ID_W+ADDR_W+19:0] aw_held;
  bit                                 w_stalled;
  logic        [     AXI_DATA_W+33:0] w_held;

  longint                             cycle;
  int unsigned                        reads_done;
  int unsigned                        writes_done;
  longint                             reads_issued = 0;  // AR and AW handshakes, never reset
  longint                             writes_issued = 0;

  function automatic string where();
    /*verilator no_inline_task*/
    return $sformatf("axi cycle %0d", cycle);
  endfunction

  function automatic void check_burst(input string channel, input logic [AXI_ID_W-1:0] id,
                                      input logic [ADDR_W-1:0] addr, input logic [7:0] len,
                                      input logic [2:0] size, input logic [1:0] burst,
                                      input logic [3:0] cache, input logic [2:0] prot);
    /*verilator no_inline_task*/
    expect_true(
        addr[OFFSET_W-1:0] == 0 && len == 8'd1 && size == 3'd5 && burst == 2'b01 &&
                cache == 4'b0011 && prot == 3'b000,
        $sformatf(
        "%s: %s id %h addr %h len %0d size %0d burst %0d cache %h prot %h",
        where(),
        channel,
        id,
        addr,
        len,
        size,
        burst,
        cache,
        prot
        ));
    expect_true(id[AXI_ID_W-1-:BANK_W] == bank_of(addr), $sformatf(
                "%s: %s id %h names bank %0d, the address %h is in bank %0d",
                where(),
                channel,
                id,
                id[AXI_ID_W-1-:BANK_W],
                addr,
                bank_of(
                    addr
                )
                ));
  endfunction

  // Oldest entry of each ID is eligible, and one of them is picked at random.
  function automatic int pick_read();
    /*verilator no_inline_task*/
    int candidates[$];
    foreach (reads[i]) begin
      bit older;
      older = 0;
      for (int k = 0; k < i; k++) if (reads[k].id == reads[i].id) older = 1;
      if (!older && reads[i].ready_cycle <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  function automatic int pick_write_rsp();
    /*verilator no_inline_task*/
    int candidates[$];
    foreach (write_rsps[i]) begin
      bit older;
      older = 0;
      for (int k = 0; k < i; k++) if (write_rsps[k].id == write_rsps[i].id) older = 1;
      if (!older && write_rsps[i].ready_cycle <= cycle) candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      write_rsps.delete();
      aw_pending.delete();
      r_busy = 0;
      r_beat = 0;
      active.delete();
      r_slot = -1;
      b_busy = 0;
      w_beat = 0;
      ar_stalled = 0;
      aw_stalled = 0;
      w_stalled = 0;
      cycle = 0;
      arready <= 0;
      awready <= 0;
      wready  <= 0;
      rvalid  <= 0;
      bvalid  <= 0;
    end else begin
      // payload stability while stalled
      if (ar_stalled) begin
        expect_true(arvalid && {arid, araddr, arlen, arsize, arburst, arcache, arprot} == ar_held,
                    $sformatf("%s: AR changed while stalled", where()));
      end
      if (aw_stalled) begin
        expect_true(awvalid && {awid, awaddr, awlen, awsize, awburst, awcache, awprot} == aw_held,
                    $sformatf("%s: AW changed while stalled", where()));
      end
      if (w_stalled) begin
        expect_true(wvalid && {wdata, wstrb, wlast, wuser} == w_held, $sformatf(
                    "%s: W changed while stalled", where()));
      end
      ar_stalled = arvalid && !arready;
      ar_held = ({arid, araddr, arlen, arsize, arburst, arcache, arprot});
      aw_stalled = awvalid && !awready;
      aw_held = ({awid, awaddr, awlen, awsize, awburst, awcache, awprot});
      w_stalled = wvalid && !wready;
      w_held = {wdata, wstrb, wlast, wuser};

      if (l2_ready) begin
        expect_true(rready && bready, $sformatf(
                    "%s: rready %0d bready %0d while initialized", where(), rready, bready));
      end

      // AR
      if (arvalid && arready) begin
        line_t line;
        reads_issued++;
        line = line_of_addr(araddr);
        check_burst("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot);
        expect_true(arid[RD_ENTRY_W-1:0] <= 4'(REFETCH_ENTRY), $sformatf(
                    "%s: ARID %h names entry %0d", where(), arid, arid[RD_ENTRY_W-1:0]));
        expect_true(!aw_pending.exists(line), $sformatf(
                    "%s: AR for line %h while its write is outstanding", where(), line));
        reads.push_back('{id: arid, line: line, ready_cycle: cycle + latency});
      end

      // R, beat by beat from several reads
      if (interleave) begin
        if (rvalid && rready) begin
          bit other_open;
          other_open = 0;
          foreach (active[a]) if (a != r_slot && active[a].beat > 0) other_open = 1;
          if (other_open) interleaved_beats++;
          active[r_slot].beat++;
          if (active[r_slot].beat == AXI_BEATS_PER_LINE) begin
            active.delete(r_slot);
            reads_done++;
          end
          r_slot = -1;
        end
        while (active.size() < ActiveReads) begin
          int index;
          bit id_busy;
          index = pick_read();
          if (index < 0) break;
          id_busy = 0;
          foreach (active[a]) if (active[a].read.id == reads[index].id) id_busy = 1;
          if (id_busy) break;
          active.push_back('{read: reads[index], data: peek(reads[index].line), beat: 0});
          reads.delete(index);
        end
        if (r_slot < 0 && active.size() > 0 && $urandom_range(99) >= backpressure) begin
          r_slot = $urandom_range(active.size() - 1);
        end
      end

      // R
      if (!interleave && rvalid && rready) begin
        r_beat++;
        if (r_beat == AXI_BEATS_PER_LINE) begin
          r_busy = 0;
          r_beat = 0;
          reads_done++;
        end
      end
      if (!interleave && !r_busy && ($urandom_range(99) >= backpressure)) begin
        int index;
        index = pick_read();
        if (index >= 0) begin
          r_current = reads[index];
          reads.delete(index);
          r_line = peek(r_current.line);
          r_busy = 1;
          r_beat = 0;
        end
      end

      // AW
      if (awvalid && awready) begin
        line_t line;
        writes_issued++;
        line = line_of_addr(awaddr);
        check_burst("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot);
        expect_true(awid[RD_ENTRY_W-1:0] == 0, $sformatf(
                    "%s: AWID %h is not {bank, 0}", where(), awid));
        writes.push_back('{id: awid, line: line});
        if (!aw_pending.exists(line)) aw_pending[line] = 0;
        aw_pending[line]++;
      end

      // W
      if (wvalid && wready) begin
        expect_true(writes.size() > 0, $sformatf("%s: W beat with no AW before it", where()));
        expect_true(wstrb == '1 && wlast == (w_beat == AXI_BEATS_PER_LINE - 1), $sformatf(
                    "%s: W beat %0d strb %h last %0d", where(), w_beat, wstrb, wlast));
        if (w_beat == 0) w_poison = wuser[0];
        else
          expect_true(w_poison == wuser[0], $sformatf("%s: wuser differs between beats", where()));
        w_line[AXI_DATA_W*w_beat+:AXI_DATA_W] = wdata;
        w_beat++;
        if (w_beat == AXI_BEATS_PER_LINE) begin
          write_t write;
          longint ready;
          bit error;
          write = writes.pop_front();
          error = write_error_line.exists(write.line);
          if (!error) begin
            mem[write.line] = w_line;
            mem_poison[write.line] = w_poison;
            note_memory_write(write.line, w_line, w_poison);
          end
          ready = cycle + 4 + $urandom_range(8);
          foreach (write_rsps[i]) begin
            if (write_rsps[i].id == write.id && write_rsps[i].ready_cycle > ready) begin
              ready = write_rsps[i].ready_cycle;
            end
          end
          write_rsps.push_back('{id: write.id, line: write.line, ready_cycle: ready,
                               error: error});
          w_beat = 0;
          writes_done++;
        end
      end

      // B
      if (bvalid && bready) begin
        line_t line;
        line = write_rsps[b_index].line;
        aw_pending[line]--;
        if (aw_pending[line] == 0) aw_pending.delete(line);
        write_rsps.delete(b_index);
        b_busy = 0;
      end
      if (!b_busy && ($urandom_range(99) >= backpressure)) begin
        b_index = pick_write_rsp();
        b_busy  = (b_index >= 0);
      end

      // drive
      if (interleave) begin
        rvalid <= (r_slot >= 0);
        if (r_slot >= 0) begin
          rid <= active[r_slot].read.id;
          rdata <= active[r_slot].data[AXI_DATA_W*active[r_slot].beat+:AXI_DATA_W];
          rlast <= (active[r_slot].beat == AXI_BEATS_PER_LINE - 1);
          rresp <= (read_error_line.exists(active[r_slot].read.line) &&
                    active[r_slot].beat == int'(active[r_slot].read.line[0])) ? RESP_SLVERR :
              RESP_OKAY;
        end
      end else begin
        rvalid <= r_busy;
        rid <= r_current.id;
        rdata <= r_line[AXI_DATA_W*r_beat+:AXI_DATA_W];
        rlast <= (r_beat == AXI_BEATS_PER_LINE - 1);
        rresp <= (read_error_line.exists(
            r_current.line
        ) && r_beat == int'(r_current.line[0])) ? RESP_SLVERR : RESP_OKAY;
      end
      bvalid <= b_busy;
      bid <= b_busy ? write_rsps[b_index].id : '0;
      bresp <= (b_busy && write_rsps[b_index].error) ? RESP_SLVERR : RESP_OKAY;
      arready <= ($urandom_range(99) >= backpressure);
      awready <= ($urandom_range(99) >= backpressure);
      wready <= ($urandom_range(99) >= backpressure);
      cycle++;
    end
  end

endmodule
