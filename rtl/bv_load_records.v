// Write-side records of the gather engine: read tracks, record ownership and dropped records.
`include "bv_defs.vh"

module bv_load_records (
    input  wire       clk,
    input  wire       rst,
    input  wire       s_kill_front,
    input  wire       s_kill_back,
    input  wire       s_init,
    input  wire [1:0] s_front_gen,
    input  wire       s_front_active,
    input  wire [1:0] s_back_gen,
    input  wire       s_back_active,
    input  wire       s_track_push,
    input  wire       s_track_two,
    input  wire       s_track_half,
    output wire       m_track_ready,
    input  wire       s_elem_valid,
    input  wire [1:0] s_elem_gen,
    input  wire       s_elem_push,
    output wire       m_elem_pop,
    output wire       m_elem_mine,
    input  wire       s_elem_apply,
    output wire       m_track_mine,
    input  wire       s_track_apply,
    output wire       m_track_two,
    output wire       m_track_half,
    output wire       m_dead_pending
);

  reg [6:0] front_elems_reg;  // records queued by the front load
  reg [6:0] front_tracks_reg;
  reg [6:0] dead_elems_reg;  // records of loads killed on the front alone
  reg [6:0] dead_tracks_reg;

  // READ TRACKS
  wire track_valid;
  wire track_pop;
  wire [3:0] track_head;
  wire [6:0] track_count;

  bv_fifo #(
      .WIDTH  (4),
      .DEPTH  (64),
      .DEPTH_W(6)
  ) u_track (
      .clk    (clk),
      .rst    (rst | s_kill_back),
      .s_valid(s_track_push),
      .s_ready(m_track_ready),
      .s_data ({s_front_gen, s_track_two, s_track_half}),
      .m_valid(track_valid),
      .m_ready(track_pop),
      .m_data (track_head),
      .m_count(track_count)
  );

  // OWNERSHIP
  // Records of a load killed on the front alone are dropped when they reach the head, because
  // the memory port drops its beats.
  wire [1:0] track_gen = track_head[3:2];
  wire elem_mine = s_elem_valid & s_back_active & (s_elem_gen == s_back_gen);
  wire track_mine = track_valid & s_back_active & (track_gen == s_back_gen);
  wire elem_dead = s_elem_valid & ~elem_mine & ~(s_front_active & (s_elem_gen == s_front_gen));
  wire track_dead = track_valid & ~track_mine & ~(s_front_active & (track_gen == s_front_gen));

  assign m_elem_mine = elem_mine;
  assign m_track_mine = track_mine;
  assign m_track_two = track_head[1];
  assign m_track_half = track_head[0];
  assign m_elem_pop = s_elem_apply | elem_dead;
  assign track_pop = s_track_apply | track_dead;

  // DEAD RECORDS
  // A new load waits until every record of a load killed on the front alone has drained.
  // Otherwise the write side could take the dead records ahead of the new load's for the end
  // of its stream, and after a few kills in a row the generation could come round to theirs.
  // No read leaves while the front is squashed, so the read count of that cycle is final.
  wire kill_front_alone = s_kill_front & ~s_kill_back;

  always @(posedge clk) begin
    if (rst | s_init) begin
      front_elems_reg  <= 7'd0;
      front_tracks_reg <= 7'd0;
    end else begin
      front_elems_reg  <= front_elems_reg + {6'd0, s_elem_push};
      front_tracks_reg <= front_tracks_reg + {6'd0, s_track_push};
    end
    if (rst | s_kill_back) begin
      dead_elems_reg  <= 7'd0;
      dead_tracks_reg <= 7'd0;
    end else begin
      dead_elems_reg <= dead_elems_reg - {6'd0, elem_dead} +
          (kill_front_alone ? front_elems_reg + {6'd0, s_elem_push} : 7'd0);
      dead_tracks_reg <= dead_tracks_reg - {6'd0, track_dead} +
          (kill_front_alone ? front_tracks_reg : 7'd0);
    end
  end

  assign m_dead_pending = (dead_elems_reg != 7'd0) | (dead_tracks_reg != 7'd0);

  wire unused = &{track_count, 1'b0};

endmodule
