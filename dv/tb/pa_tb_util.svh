// ============================================================================
// pa_tb_util.svh : error log, random numbers and sample streams
// ============================================================================

// ---- Error log ----
class pa_tb_log;
  static int errors    = 0;
  static int shown     = 0;
  static int max_shown = 40;
  static bit verbose   = 0;

  static function void error(string message);
    errors++;
    if (shown < max_shown) begin
      shown++;
      $display("ERROR   %s", message);
      if (shown == max_shown) $display("ERROR   further errors are counted, not shown");
    end
  endfunction

  static function void info(string message);
    $display("INFO    %s", message);
  endfunction

  static function void debug(string message);
    if (verbose) $display("DEBUG   %s", message);
  endfunction

  static function void check(bit condition, string message);
    if (!condition) error(message);
  endfunction
endclass

// Distance on a circle of the given size
function automatic bit pa_tb_near(real value, real target, real tolerance, real size);
  real distance = value - target;
  distance = distance - size * $floor(distance / size + 0.5);
  return distance <= tolerance && distance >= -tolerance;
endfunction

// ---- Random numbers ----
// A private xorshift generator keeps every stream reproducible from the seed
// whatever order the simulator runs the processes in.
class pa_tb_rng;
  longint unsigned state;
  bit              have_spare;
  real             spare;

  function new(longint unsigned seed);
    state      = seed ^ 64'h9E37_79B9_7F4A_7C15;
    have_spare = 0;
    if (state == 0) state = 1;
    void'(next64());
  endfunction

  function longint unsigned next64();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned bits32();
    longint unsigned value = next64();
    return value[63:32];
  endfunction

  function int range(int low, int high);
    longint unsigned span = longint'(high) - longint'(low) + 1;
    return low + int'(next64() % span);
  endfunction

  function real uniform();
    longint unsigned value = next64() >> 11;
    return (real'(value) + 0.5) / 9007199254740992.0;
  endfunction

  function real gauss();
    real radius;
    real angle;
    if (have_spare) begin
      have_spare = 0;
      return spare;
    end
    radius     = $sqrt(-2.0 * $ln(uniform()));
    angle      = 2.0 * 3.14159265358979323846 * uniform();
    spare      = radius * $sin(angle);
    have_spare = 1;
    return radius * $cos(angle);
  endfunction
endclass

// ---- Recorded port samples ----
// One entry per counted strobe: the 4-bit I and Q and the cycle of the edge
// that took it. The index is the port's input index k.
class pa_tb_stream;
  byte    sample_i[$];
  byte    sample_q[$];
  longint edge_cycle[$];

  function void clear();
    sample_i.delete();
    sample_q.delete();
    edge_cycle.delete();
  endfunction

  function void push(byte i, byte q, longint cycle);
    sample_i.push_back(i);
    sample_q.push_back(q);
    edge_cycle.push_back(cycle);
  endfunction

  function longint size();
    return sample_i.size();
  endfunction
endclass

// ---- Blanking settings in force from an input index ----
class pa_tb_blank_setting;
  longint from_index;
  bit     enable;
  int     threshold;
  int     hold;
endclass

// ---- Pulse blanking of one port ----
// Runs on every sample of the port from reset. Settings apply from the index
// recorded with them.
class pa_tb_blanker;
  pa_tb_stream        stream;
  bit                 present;
  pa_tb_blank_setting settings   [$];
  bit                 blanked    [$];
  int                 hold_count;

  function new(pa_tb_stream stream, bit present);
    this.stream  = stream;
    this.present = present;
    reset();
  endfunction

  function void reset();
    pa_tb_blank_setting none = new();
    settings.delete();
    blanked.delete();
    none.from_index = 0;
    none.enable     = 0;
    none.threshold  = 0;
    none.hold       = 0;
    settings.push_back(none);
    hold_count = 0;
  endfunction

  function void configure(longint from_index, bit enable, int threshold, int hold);
    pa_tb_blank_setting setting = new();
    setting.from_index = from_index;
    setting.enable     = enable && present;
    setting.threshold  = threshold;
    setting.hold       = hold;
    settings.push_back(setting);
  endfunction

  function bit is_blanked(longint k);
    while (blanked.size() <= k) begin
      longint             index = blanked.size();
      pa_tb_blank_setting setting = settings[0];
      int                 level;
      bit                 blank;
      if (index >= stream.size()) begin
        pa_tb_log::error($sformatf(
                         "blanking asked for sample %0d, only %0d recorded", k, stream.size()));
        return 0;
      end
      foreach (settings[s]) if (settings[s].from_index <= index) setting = settings[s];
      level = (stream.sample_i[index] < 0 ? -stream.sample_i[index] : stream.sample_i[index]) +
              (stream.sample_q[index] < 0 ? -stream.sample_q[index] : stream.sample_q[index]);
      if (!setting.enable) begin
        hold_count = 0;
        blank      = 0;
      end else if (level >= setting.threshold) begin
        hold_count = setting.hold;
        blank      = 1;
      end else if (hold_count > 0) begin
        hold_count--;
        blank = 1;
      end else begin
        blank = 0;
      end
      blanked.push_back(blank);
    end
    return blanked[k];
  endfunction

  // Blanked samples with first < k <= last
  function longint count_between(longint first, longint last);
    longint count = 0;
    for (longint k = first + 1; k <= last; k++) count += is_blanked(k);
    return count;
  endfunction
endclass
