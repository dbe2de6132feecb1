// ============================================================================
// pa_sched_if.sv : front end selections and sample schedule
// ============================================================================

// Every selection is answered exactly two cycles after sel, with its tag and
// any retune. A retune applies from the input sample after the selection.
interface pa_sched_if;
  import pa_pkg::*;

  // Front end to sequencer
  logic               sel;
  logic [INDEX_W-1:0] sel_index;
  logic [COUNT_W-1:0] sel_blanked;

  // Sequencer to front end
  logic               tag_valid;
  pa_tag_t            tag;
  logic               retune;
  pa_retune_t         retune_words;
  logic               start;
  pa_festart_t        start_cfg;

  modport frontend(
      output sel,
      output sel_index,
      output sel_blanked,
      input  tag_valid,
      input  tag,
      input  retune,
      input  retune_words,
      input  start,
      input  start_cfg
  );

  modport sequencer(
      input  sel,
      input  sel_index,
      input  sel_blanked,
      output tag_valid,
      output tag,
      output retune,
      output retune_words,
      output start,
      output start_cfg
  );

  modport monitor(
      input sel,
      input sel_index,
      input sel_blanked,
      input tag_valid,
      input tag,
      input retune,
      input retune_words,
      input start,
      input start_cfg
  );
endinterface
