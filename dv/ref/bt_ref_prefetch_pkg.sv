// Reference model of the per-core stride prefetchers.
package bt_ref_prefetch_pkg;

  import bt_pkg::*;

  localparam int PREFETCH_STREAMS = 4;
  localparam int PREFETCH_MAX_STRIDE = 63;
  localparam int PREFETCH_PAGE_LINES = 64;

  typedef struct {
    bit              valid;
    logic [PC_W-1:0] pc;
    longint          last;
    int              stride;
    int              confidence;
  } prefetch_stream_t;

  class bt_ref_prefetch;
    prefetch_stream_t streams[NUM_CORES][PREFETCH_STREAMS];
    longint asked;

    function new();
      clear();
      asked = 0;
    endfunction

    // every stream invalid, as after reset and while prefetch_en is 0
    function void clear();
      foreach (streams[c, s]) streams[c][s].valid = 0;
    endfunction

    static function int stream_of(input logic [PC_W-1:0] pc);
      logic [1:0] index;
      index = pc[1:0] ^ pc[3:2] ^ pc[5:4] ^ pc[7:6] ^ pc[9:8] ^ pc[11:10];
      return int'(index);
    endfunction

    // One accepted ReadShared. Returns 1 with the target line when it asks for a prefetch.
    function bit train(input int core, input longint line, input logic [PC_W-1:0] pc,
                       output longint target);
      int s;
      longint difference;
      target = 0;
      s = stream_of(pc);
      if (!streams[core][s].valid || streams[core][s].pc != pc) begin
        streams[core][s] = '{valid: 1, pc: pc, last: line, stride: 0, confidence: 0};
        return 0;
      end
      difference = line - streams[core][s].last;
      if (difference == 0) return 0;
      if (difference == longint'(streams[core][s].stride)) begin
        streams[core][s].last = line;
        if (streams[core][s].confidence < 3) streams[core][s].confidence++;
      end else if (streams[core][s].confidence >= 2) begin
        streams[core][s].confidence--;
        return 0;
      end else if (difference >= -PREFETCH_MAX_STRIDE && difference <= PREFETCH_MAX_STRIDE) begin
        streams[core][s] = '{valid: 1, pc: pc, last: line, stride: int'(difference), confidence: 1};
        return 0;
      end else begin
        streams[core][s] = '{valid: 1, pc: pc, last: line, stride: 0, confidence: 0};
        return 0;
      end
      if (streams[core][s].confidence < 2) return 0;
      target = line + 2 * longint'(streams[core][s].stride);
      if (target / PREFETCH_PAGE_LINES != line / PREFETCH_PAGE_LINES || target < 0) return 0;
      asked++;
      return 1;
    endfunction
  endclass

endpackage
