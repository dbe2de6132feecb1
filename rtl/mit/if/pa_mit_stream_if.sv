// ============================================================================
// pa_mit_stream_if.sv : sample stream between the units of one port
// ============================================================================

// valid comes at most once in STROBE_SPACING cycles and is never held off.
// empty marks a sample that the delay line never held (after reset or an
// immediate apply): it is zero with blank set and changes no unit's state.
// apply and window are the marks of the sample that carries them.
interface pa_mit_stream_if #(
    parameter int WIDTH = pa_mit_pkg::STREAM_W
);

  logic                    valid;
  logic signed [WIDTH-1:0] i;
  logic signed [WIDTH-1:0] q;
  logic                    blank;
  logic                    empty;
  logic                    apply;
  logic                    window;

  modport source(
      output valid,
      output i,
      output q,
      output blank,
      output empty,
      output apply,
      output window
  );

  modport sink(
      input valid,
      input i,
      input q,
      input blank,
      input empty,
      input apply,
      input window
  );

endinterface
