// One direction of one link region with a fixed delay and an error injector

module tb_link_wire #(
    parameter int FLIT_W = 111,
    parameter int DATA_LSB = 47,  // payload position inside the flit, for double flips in one word
    parameter int DATA_W = 64,
    parameter int LAST_BIT = 11,
    parameter int DELAY = 24,
    parameter int SEED = 1
) (
    input logic clk,
    input logic in_valid,
    input logic [FLIT_W-1:0] in_flit,
    output logic out_valid,
    output logic [FLIT_W-1:0] out_flit
);

  typedef struct {
    logic [FLIT_W-1:0] flit;
    longint due;
  } wire_slot_t;

  // ERROR RATES, parts per million of flits
  int flip_ppm = 0;
  int double_ppm = 0;
  int drop_ppm = 0;
  int dup_ppm = 0;
  int dup_flit_ppm = 0;
  bit blackout = 1'b0;  // every flit is lost
  int delay = DELAY;  // cycles from send to the far end, changed only before traffic
  int drop_next = 0;  // the next numbered flits are lost, for directed cases

  // COUNTS
  int flits_in = 0;
  int flips = 0;
  int doubles = 0;
  int drops = 0;
  int dups = 0;
  int dup_flits = 0;

  wire_slot_t queue[$];
  logic [FLIT_W-1:0] message[$];
  longint now = 0;
  longint last_due = 0;
  int unsigned rng_state;

  initial begin
    rng_state = SEED;
    out_valid = 1'b0;
    out_flit = '0;
  end

  function automatic int unsigned next_random();
    rng_state = rng_state * 32'd1664525 + 32'd1013904223;
    return rng_state ^ (rng_state >> 15);
  endfunction

  function automatic bit chance(int ppm);
    return (next_random() % 1000000) < ppm;
  endfunction

  // The output register is the last cycle of the delay, so a flit sent in cycle t is valid at
  // the far end in cycle t + delay.
  function automatic void enqueue(logic [FLIT_W-1:0] flit);
    wire_slot_t slot;
    longint due = now + delay - 1;
    if (due <= last_due) due = last_due + 1;
    last_due = due;
    slot.flit = flit;
    slot.due = due;
    queue.push_back(slot);
  endfunction

  // WIRE
  always @(posedge clk) begin
    logic [FLIT_W-1:0] flit;
    int bit_index;
    int word;
    int first;
    int second;

    now = now + 1;

    if (queue.size() > 0 && queue[0].due <= now) begin
      out_valid <= 1'b1;
      out_flit <= queue[0].flit;
      void'(queue.pop_front());
    end else begin
      out_valid <= 1'b0;
    end

    if (in_valid) begin
      flits_in++;
      flit = in_flit;
      message.push_back(in_flit);
      if (drop_next > 0 && in_flit[2:0] != 3'd0 && in_flit[2:0] != 3'd7) begin
        drop_next--;
        drops++;
      end else if (blackout || chance(drop_ppm)) begin
        drops++;
      end else begin
        if (chance(flip_ppm)) begin
          bit_index = next_random() % FLIT_W;
          flit[bit_index] = ~flit[bit_index];
          flips++;
        end
        if (chance(double_ppm)) begin
          word = next_random() % (DATA_W / 64 > 0 ? DATA_W / 64 : 1);
          first = next_random() % 64;
          second = (first + 1 + next_random() % 63) % 64;
          flit[DATA_LSB+word*64+first] = ~flit[DATA_LSB+word*64+first];
          flit[DATA_LSB+word*64+second] = ~flit[DATA_LSB+word*64+second];
          doubles++;
        end
        enqueue(flit);
        if (chance(dup_flit_ppm)) begin
          enqueue(flit);
          dup_flits++;
        end
      end

      // A duplicate repeats the whole message as it was sent, right behind it.
      if (in_flit[LAST_BIT]) begin
        if (chance(dup_ppm)) begin
          foreach (message[index]) enqueue(message[index]);
          dups++;
        end
        message.delete();
      end
    end
  end

endmodule
