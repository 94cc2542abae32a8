module mb_adc_bfm #(
    parameter int NRAIL   = 8,
    parameter int CHAN_W  = 3,
    parameter int DATA_W  = 12,
    parameter int MAX_LOG = 4096  // samples kept per rail
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic [CHAN_W-1:0] chan,
    input  logic              start,
    output logic              done,
    output logic [DATA_W-1:0] data
);

  localparam int CODE_MAX = (1 << DATA_W) - 1;
  localparam int GROUP = 16;  // samples per median

  typedef enum int {
    OUTLIER_HIGH,
    OUTLIER_LOW,
    OUTLIER_SPLIT
  } outlier_kind_t;

  // SETTINGS
  int unsigned latency = 96;  // start cycle to done cycle
  bit stall;  // never answer, for the conversion timeout
  bit dead[NRAIL];  // channel never converts; a start on it is dropped
  int rail_code[NRAIL];
  int noise[NRAIL];  // uniform in [-noise, +noise] LSB
  int unsigned outlier_count[NRAIL];  // outliers in each group of 16 samples
  outlier_kind_t outlier_kind[NRAIL];
  int outlier_offset[NRAIL];
  logic [31:0] rng_state = 32'hACE1_2468;

  // LOG
  int log_data[NRAIL][MAX_LOG];
  int unsigned log_count[NRAIL];
  int unsigned conversions;
  int unsigned dead_starts;
  int unsigned overlap_errors;
  int unsigned group_position[NRAIL];

  initial begin
    for (int r = 0; r < NRAIL; r++) begin
      rail_code[r] = CODE_MAX / 2;
      noise[r] = 0;
      outlier_count[r] = 0;
      outlier_kind[r] = OUTLIER_HIGH;
      outlier_offset[r] = 400;
      log_count[r] = 0;
      group_position[r] = 0;
    end
  end

  // set_rail(rail, code, noise_lsb): nominal output code and noise amplitude
  task automatic set_rail(input int rail, input int code, input int noise_lsb = 0);
    rail_code[rail] = code;
    noise[rail] = noise_lsb;
  endtask

  // set_outliers(rail, count, kind, offset): count of every 16 samples land offset away
  task automatic set_outliers(input int rail, input int unsigned count,
                              input outlier_kind_t kind = OUTLIER_HIGH, input int offset = 400);
    outlier_count[rail]  = count;
    outlier_kind[rail]   = kind;
    outlier_offset[rail] = offset;
  endtask

  // set_seed(seed): noise and outlier positions
  task automatic set_seed(input logic [31:0] seed);
    rng_state = (seed == 0) ? 32'h1 : seed;
  endtask

  // clear_log(): forget the returned samples
  task automatic clear_log();
    for (int r = 0; r < NRAIL; r++) begin
      log_count[r] = 0;
      group_position[r] = 0;
    end
  endtask

  // write_log(file): one line "rail sample" per returned sample, in order
  task automatic write_log(input string file);
    int fd;
    fd = $fopen(file, "w");
    if (fd == 0) $fatal(1, "adc: cannot open %s", file);
    for (int r = 0; r < NRAIL; r++) begin
      for (int i = 0; i < log_count[r] && i < MAX_LOG; i++)
      $fdisplay(fd, "%0d %0d", r, log_data[r][i]);
    end
    $fclose(fd);
  endtask

  function automatic logic [31:0] next_random();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  // Outliers take the first positions of each group; the sorting network
  // downstream must not care where they fall.
  function automatic int sample_value(input int rail);
    int value;
    int position;
    value = rail_code[rail];
    if (noise[rail] > 0) value += int'(next_random() % (2 * noise[rail] + 1)) - noise[rail];
    position = group_position[rail];
    if (position < outlier_count[rail]) begin
      case (outlier_kind[rail])
        OUTLIER_HIGH: value += outlier_offset[rail];
        OUTLIER_LOW:  value -= outlier_offset[rail];
        default:      value += (position % 2 == 0) ? outlier_offset[rail] : -outlier_offset[rail];
      endcase
    end
    group_position[rail] = (position + 1) % GROUP;
    if (value < 0) value = 0;
    if (value > CODE_MAX) value = CODE_MAX;
    return value;
  endfunction

  // CONVERSION
  logic                     busy_q;
  int unsigned              count_q;
  logic        [CHAN_W-1:0] chan_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= 0;
      chan_q  <= '0;
      done    <= 1'b0;
      data    <= '0;
    end else begin
      done <= 1'b0;
      if (start === 1'b1) begin
        if (busy_q) begin
          overlap_errors <= overlap_errors + 1;
          $error("adc: start on channel %0d while a conversion is in flight", chan);
        end
        if ($isunknown(chan) || int'(chan) >= NRAIL) $error("adc: start with channel %0d", chan);
        // A dead channel leaves the converter free, so the start that follows
        // the digest's timeout is no overlap.
        if (!$isunknown(chan) && int'(chan) < NRAIL && dead[int'(chan)]) begin
          busy_q <= 1'b0;
          dead_starts <= dead_starts + 1;
        end else begin
          busy_q <= 1'b1;
        end
        chan_q  <= chan;
        count_q <= (latency > 1) ? latency - 1 : 0;
      end else if (busy_q && !stall) begin
        if (count_q <= 1) begin
          int value;
          int rail;
          rail  = int'(chan_q);
          value = (rail < NRAIL) ? sample_value(rail) : 0;
          done   <= 1'b1;
          data   <= DATA_W'(value);
          busy_q <= 1'b0;
          conversions <= conversions + 1;
          if (rail < NRAIL) begin
            if (log_count[rail] < MAX_LOG) log_data[rail][log_count[rail]] <= value;
            log_count[rail] <= log_count[rail] + 1;
          end
        end else begin
          count_q <= count_q - 1;
        end
      end
      if (start === 1'bx) $error("adc: start unknown");
    end
  end

endmodule
