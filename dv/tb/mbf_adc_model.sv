// ============================================================================
// mbf_adc_model.sv : ADC array model with echo playback
// ============================================================================

module mbf_adc_model
  import mbf_pkg::*;
  import mbf_tb_pkg::*;
(
    input  logic                                 i_clk,
    output logic                                 o_valid,
    output logic   [NUM_CHANNELS-1:0][ADC_W-1:0] o_data,
    output logic   [NUM_CHANNELS-1:0]            o_overrange,
    output longint                               o_sample_index
);

  localparam int ADC_MAX = (1 << (ADC_W - 1)) - 1;
  localparam int ADC_MIN = -(1 << (ADC_W - 1));
  localparam real PI = 3.14159265358979;
  localparam real ENVELOPE_SIGMAS = 5.0;

  typedef enum int {
    BASE_ZERO,
    BASE_RAMP,
    BASE_CONSTANT
  } base_e;

  typedef enum int {
    ECHO_FILE,
    ECHO_POINT
  } echo_e;

  // Point scatterer seen by every lane, delays in samples after the trigger
  typedef struct {
    echo_e  kind;
    longint start;
    string  file_name;
    real    delay[NUM_CHANNELS];
    real    frequency;
    real    sigma;
    real    amplitude;
    int     length;
  } echo_t;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  base_e  base = BASE_ZERO;
  int     constant_value      [NUM_CHANNELS];
  int     gap_percent = 0;
  longint gap_index = -1;
  int     gap_cycles = 0;
  longint gap_queue_index[$];
  int     gap_queue_cycles[$];

  // Overrange flag bursts, laid over the echoes without changing a sample
  longint                  burst_start [$];
  int                      burst_length[$];
  logic [NUM_CHANNELS-1:0] burst_lanes [$];
  bit     running = 1'b1;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  echo_t  echoes              [           $];
  echo_t  active;
  echo_t  older               [           $];
  bit     active_valid = 1'b0;
  int     file_handle = 0;
  longint next_index = 0;
  int     gap_left = 0;
  longint samples_played = 0;
  longint file_samples = 0;

  initial begin
    o_valid = 1'b0;
    o_data = '0;
    o_overrange = '0;
    o_sample_index = -1;
    foreach (constant_value[lane]) constant_value[lane] = 0;
  end

  // --------------------------------------------------------------------------
  // Scheduling
  // --------------------------------------------------------------------------
  function automatic void play_file(string file_name, longint start);
    echo_t echo;
    echo.kind = ECHO_FILE;
    echo.start = start;
    echo.file_name = file_name;
    echo.length = 0;
    echoes.push_back(echo);
  endfunction

  // Ends every echo, queued or playing, so that the lanes carry the base value
  function automatic void stop_echoes();
    echoes.delete();
    older.delete();
    active_valid = 1'b0;
    if (file_handle != 0) begin
      $fclose(file_handle);
      file_handle = 0;
    end
  endfunction

  // Flags the lanes of a mask for length samples from index on
  function automatic void add_overrange_burst(longint index, int length,
                                              logic [NUM_CHANNELS-1:0] lanes);
    burst_start.push_back(index);
    burst_length.push_back(length);
    burst_lanes.push_back(lanes);
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] burst_flags(longint index);
    logic [NUM_CHANNELS-1:0] flags = '0;
    foreach (burst_start[n]) begin
      if (index >= burst_start[n] && index < burst_start[n] + burst_length[n]) begin
        flags |= burst_lanes[n];
      end
    end
    return flags;
  endfunction

  // Valid gaps in index order, each before the sample it names
  function automatic void add_gap(longint index, int cycles);
    gap_queue_index.push_back(index);
    gap_queue_cycles.push_back(cycles);
  endfunction

  // Point echo from lane positions and a scatterer, all in metres
  function automatic void play_point(longint start, real lane_x[NUM_CHANNELS],
                                     real lane_z[NUM_CHANNELS], real target_x, real target_z,
                                     real origin_x, real origin_z, real sound_speed, real frequency,
                                     real amplitude, real bandwidth = 0.6);
    echo_t echo;
    real   per_metre = SAMPLE_RATE_HZ / sound_speed;
    real   transmit = $sqrt((target_x - origin_x) ** 2 + (target_z - origin_z) ** 2);
    real   sigma_f = bandwidth * frequency / (2.0 * $sqrt(2.0 * $ln(2.0)));
    real   longest = 0.0;
    echo.kind = ECHO_POINT;
    echo.start = start;
    echo.frequency = frequency / SAMPLE_RATE_HZ;
    echo.sigma = SAMPLE_RATE_HZ / (2.0 * PI * sigma_f);
    echo.amplitude = amplitude;
    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      real receive = $sqrt((target_x - lane_x[lane]) ** 2 + (target_z - lane_z[lane]) ** 2);
      echo.delay[lane] = (transmit + receive) * per_metre;
      if (echo.delay[lane] > longest) longest = echo.delay[lane];
    end
    echo.length = int'(longest + ENVELOPE_SIGMAS * echo.sigma) + 1;
    echoes.push_back(echo);
  endfunction

  function automatic real echo_delay(int lane);
    return active.delay[lane];
  endfunction

  // --------------------------------------------------------------------------
  // Sample generation
  // --------------------------------------------------------------------------
  function automatic int base_value(int lane, longint index);
    case (base)
      BASE_RAMP: return int'((index + longint'(lane) * 97) % (1 << ADC_W)) + ADC_MIN;
      BASE_CONSTANT: return constant_value[lane];
      default: return 0;
    endcase
  endfunction

  function automatic void clip(input real value, output int sample, output bit overrange);
    int rounded = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    overrange = 1'b0;
    sample = rounded;
    if (rounded > ADC_MAX) begin
      sample = ADC_MAX;
      overrange = 1'b1;
    end else if (rounded < ADC_MIN) begin
      sample = ADC_MIN;
      overrange = 1'b1;
    end
  endfunction

  task automatic start_echo(longint index);
    if (file_handle != 0) begin
      $fclose(file_handle);
      file_handle = 0;
    end
    if (active_valid && active.kind == ECHO_POINT) older.push_back(active);
    active = echoes.pop_front();
    active_valid = 1'b1;
    if (active.kind == ECHO_FILE) begin
      file_handle = $fopen(active.file_name, "r");
      if (file_handle == 0) $fatal(1, "ADC: cannot open echo file %s", active.file_name);
      file_samples = 0;
    end
  endtask

  task automatic next_sample(input longint index, output logic [NUM_CHANNELS-1:0][ADC_W-1:0] data,
                             output logic [NUM_CHANNELS-1:0] overrange);
    int     sample;
    bit     over;
    longint offset;

    while (echoes.size() > 0 && echoes[0].start <= index) start_echo(index);

    for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
      data[lane] = ADC_W'(base_value(lane, index));
      overrange[lane] = 1'b0;
    end
    if (!active_valid && older.size() == 0) return;

    offset = index - active.start;
    if (active.kind == ECHO_FILE) begin
      for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
        logic [15:0] word;
        if ($fscanf(file_handle, "%h", word) != 1) begin
          if (lane != 0) $fatal(1, "ADC: echo file %s ends inside a sample", active.file_name);
          $fclose(file_handle);
          file_handle  = 0;
          active_valid = 1'b0;
          return;
        end
        data[lane] = word[ADC_W-1:0];
        overrange[lane] = word[ADC_W];
      end
      file_samples++;
    end else begin
      older = older.find(e) with (index - e.start < e.length);
      if (offset >= active.length) begin
        active_valid = 1'b0;
      end
      for (int lane = 0; lane < NUM_CHANNELS; lane++) begin
        real total = 0.0;
        bit any = 0;
        echo_t list[$];
        list = older;
        if (active_valid) list.push_back(active);
        foreach (list[n]) begin
          real tau = real'(index - list[n].start) - list[n].delay[lane];
          if (tau > -ENVELOPE_SIGMAS * list[n].sigma && tau < ENVELOPE_SIGMAS * list[n].sigma) begin
            any = 1;
            total += list[n].amplitude * $exp(
                -0.5 * (tau / list[n].sigma) ** 2
            ) * $cos(
                2.0 * PI * list[n].frequency * tau
            );
          end
        end
        if (any) begin
          clip(total + real'(base_value(lane, index)), sample, over);
          data[lane] = ADC_W'(sample);
          overrange[lane] = over;
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sample stream
  // --------------------------------------------------------------------------
  always @(posedge i_clk) begin
    bit present;
    present = running;
    if (gap_index < 0 && gap_left == 0 && gap_queue_index.size() > 0) begin
      gap_index  = gap_queue_index.pop_front();
      gap_cycles = gap_queue_cycles.pop_front();
    end
    if (present && gap_index >= 0 && next_index == gap_index) begin
      gap_left  = gap_cycles;
      gap_index = -1;
    end
    if (gap_left > 0) begin
      gap_left--;
      present = 1'b0;
    end else if (present && gap_percent > 0 && $urandom_range(99) < gap_percent) begin
      present = 1'b0;
    end

    if (present) begin
      logic [NUM_CHANNELS-1:0][ADC_W-1:0] data;
      logic [NUM_CHANNELS-1:0]            overrange;
      next_sample(next_index, data, overrange);
      o_valid        <= 1'b1;
      o_data         <= data;
      o_overrange    <= overrange | burst_flags(next_index);
      o_sample_index <= next_index;
      next_index++;
      samples_played++;
    end else begin
      o_valid <= 1'b0;
    end
  end

endmodule
