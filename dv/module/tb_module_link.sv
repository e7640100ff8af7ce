// Link from a secondary's lane 0 to one input of the primary

module tb_module_link
  import nd_pkg::*;
#(
    parameter int unsigned Input = 0
) (
    input  logic                    clk,
    input  logic                    started,
    input  longint                  crossing,
    input  logic   [FrameWidth-1:0] lane_frame,
    input  logic                    lane_valid,
    input  logic                    lane_ready,
    output logic   [FrameWidth-1:0] merge_frame,
    output logic                    merge_valid,
    output logic                    merge_lock
);

  import "DPI-C" function int tb_link_delay(input int link);
  import "DPI-C" function int tb_link_header_error(
    input int     link,
    input longint crossing,
    input int     sync,
    input int     sync_before
  );
  import "DPI-C" function int tb_link_bad_type(
    input int     link,
    input longint crossing
  );
  import "DPI-C" function void tb_link_bad_type_done(input int link);
  import "DPI-C" function int tb_link_lock(
    input int     link,
    input longint crossing
  );
  import "DPI-C" function void tb_module_model_input_frame(
    input int              link,
    input int              sync,
    input longint unsigned payload,
    input longint          crossing
  );
  import "DPI-C" function void tb_module_model_input_lock(
    input int     link,
    input longint crossing,
    input int     lock
  );

  // The lock edge falls in this cycle of its crossing, and no frame is delivered
  // in that crossing, so every frame is clear of the synchronizer's two edges
  localparam int unsigned LockPhase = 6;

  typedef struct {
    longint due;
    logic [FrameWidth-1:0] frame;
  } flight_t;

  flight_t flight[$];
  longint link_cycle;
  longint crossing_before;
  int phase;
  int delay;
  int lock_level;
  int lock_before;
  longint delivered;
  longint suppressed;
  longint header_errors;
  longint bad_types;
  logic [FrameWidth-1:0] frame;
  int sync;
  int sync_before;

  initial begin
    merge_frame = '0;
    merge_valid = 1'b0;
    merge_lock = 1'b1;
    link_cycle = 0;
    phase = 0;
    crossing_before = -1;
    delivered = 0;
    suppressed = 0;
    header_errors = 0;
    bad_types = 0;
    sync_before = 0;
    wait (started);
    delay = tb_link_delay(Input);
  end

  always @(posedge clk) begin
    if (started) begin
      link_cycle <= link_cycle + 1;

      // Frame taken at this edge by the primary
      if (merge_valid)
        tb_module_model_input_frame(Input, int'(merge_frame[FrameWidth-1:PayloadWidth]),
                                    merge_frame[PayloadWidth-1:0], crossing);

      // Pull of the secondary's lane 0
      if (lane_valid && lane_ready) begin
        flight.push_back('{due: link_cycle + longint'(delay), frame: lane_frame});
      end

      // Lock
      phase = crossing == crossing_before ? phase + 1 : 0;
      crossing_before = crossing;
      lock_level = tb_link_lock(Input, crossing);
      lock_before = tb_link_lock(Input, crossing - 1);
      if (phase == LockPhase && lock_level != int'(merge_lock)) begin
        merge_lock <= lock_level[0];
        tb_module_model_input_lock(Input, crossing, lock_level);
        $display("tb: input %0d lock %0d in crossing %0d", Input, lock_level, crossing);
      end

      // Delivery
      merge_valid <= 1'b0;
      if (flight.size() > 0 && flight[0].due <= link_cycle) begin
        frame = flight.pop_front().frame;
        if (lock_level == 0 || lock_before == 0) begin
          suppressed++;
        end else begin
          sync = tb_link_header_error(Input, crossing, int'(frame[FrameWidth-1:PayloadWidth]),
                                      sync_before);
          sync_before = int'(frame[FrameWidth-1:PayloadWidth]);
          if (sync >= 0) begin
            frame[FrameWidth-1:PayloadWidth] = SyncWidth'(sync);
            header_errors++;
            $display("tb: input %0d frame with sync header %0d in crossing %0d", Input, sync,
                     crossing);
          end else if (frame[FrameWidth-1:PayloadWidth] == SyncControl && tb_link_bad_type(
                  Input, crossing
              ) != 0) begin
            // The first payload bit on the line ends up in bit 58 after the
            // descrambler, so flipping it turns each known block type into an
            // unknown one (0x1E to 0x1A, 0x4B to 0x4F, 0x2D to 0x29, 0x55 to
            // 0x51) and leaves the descrambler state for the next frame as it was.
            frame[0] = !frame[0];
            tb_link_bad_type_done(Input);
            bad_types++;
            $display("tb: input %0d control frame with a bad block type in crossing %0d", Input,
                     crossing);
          end
          merge_frame <= frame;
          merge_valid <= 1'b1;
          delivered++;
        end
      end
    end
  end

  final
    $display(
        "tb: input %0d delivered %0d frames, %0d lost to lock, %0d header errors, %0d bad types",
        Input,
        delivered,
        suppressed,
        header_errors,
        bad_types
    );

endmodule
