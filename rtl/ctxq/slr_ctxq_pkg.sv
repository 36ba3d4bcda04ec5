// Descriptor ring types

package slr_ctxq_pkg;

  import slr_pkg::*;

  localparam int DESC_BYTES_LOG2 = 6;
  localparam int DESC_HEAD_WORDS = 4;
  localparam int SETTLE_CYCLES = 3;
  localparam int SETTLE_W = 2;

  // job state of one context
  typedef enum logic [2:0] {
    CS_IDLE,
    CS_FETCH,
    CS_CHECK,
    CS_RUN,
    CS_STOP
  } ctx_state_e;

  // context reset sequence
  typedef enum logic [1:0] {
    RS_IDLE,
    RS_DRAIN,
    RS_CLEAR,
    RS_INVAL
  } reset_state_e;

  // the descriptor words that carry fields
  typedef logic [DESC_HEAD_WORDS-1:0][31:0] desc_head_t;

  // lowest detail code wins when a descriptor breaks several rules
  function automatic desc_err_e desc_check(input desc_head_t word, input logic reserved_tail,
                                           input logic [COORD_W-1:0] width);
    logic [       23:0] pitch;
    logic [        1:0] scale;
    logic [COORD_W+1:0] min_pitch;
    pitch = word[3][23:0];
    scale = word[0][11:10];
    min_pitch = {width >> scale, 2'b00};
    if (word[0][7:0] != DESC_KIND_WRITEBACK) begin
      return DESC_ERR_KIND;
    end
    if (word[0][9] || word[0][15] || (word[2][31:8] != '0) || (word[3][31:24] != '0)
        || reserved_tail) begin
      return DESC_ERR_RESERVED;
    end
    if ((word[1][5:0] != '0) || (pitch[5:0] != '0)) begin
      return DESC_ERR_ALIGN;
    end
    if (pitch < 24'(min_pitch)) begin
      return DESC_ERR_SIZE;
    end
    if (word[0][14:12] > 3'd1) begin
      return DESC_ERR_FORMAT;
    end
    return DESC_ERR_NONE;
  endfunction

endpackage
