// SUPPLY DIGEST REGISTERS
localparam logic [15:0] SUP_CTRL_REG = 16'h3000;
localparam logic [15:0] SUP_ORDER_REG = 16'h3004;
localparam logic [15:0] SUP_TIMEOUT_REG = 16'h3008;
localparam logic [15:0] SUP_STATUS_REG = 16'h300C;
localparam logic [15:0] SUP_RESULT_REG = 16'h3010;
localparam logic [15:0] SUP_RAIL_NOM_REG = 16'h3100;
localparam logic [15:0] SUP_RAIL_WIN_REG = 16'h3104;
localparam logic [15:0] SUP_RAIL_PARENT_REG = 16'h3108;
localparam logic [15:0] SUP_RAIL_STAT_REG = 16'h3200;

// BOOT-IMAGE READER REGISTERS
localparam logic [15:0] IMG_BASE_REG = 16'h8000;
localparam logic [15:0] IMG_LEN_REG = 16'h8004;
localparam logic [15:0] IMG_RETRY_REG = 16'h8008;
localparam logic [15:0] IMG_STATUS_REG = 16'h800C;
localparam logic [15:0] IMG_CRC_REG = 16'h8010;
localparam logic [15:0] IMG_TRAILER_REG = 16'h8014;
localparam logic [15:0] IMG_ERR_ADDR_REG = 16'h8018;

localparam int ADC_LATENCY = 96;
localparam int ST_SW_EVENTS = 32'h0000_000C;  // SW_DONE and SW_FAIL

mb_tlm_pkg::mb_tlm_sup sup_model;

// Scratch files of a test (ADC logs, NumPy results) go under +OUTDIR.
function automatic string eng_outdir();
  string dir;
  if (!$value$plusargs("OUTDIR=%s", dir)) dir = "build/test";
  return dir;
endfunction

// The NumPy check runs under +PYTHON, which must have NumPy.
function automatic string eng_python();
  string python;
  if (!$value$plusargs("PYTHON=%s", python)) python = "python3";
  return python;
endfunction

// ADC PORT MONITOR
typedef struct {
  longint unsigned start;
  longint unsigned done;
  int              chan;
  int              data;
  bit              answered;
} adc_conv_t;

adc_conv_t adc_convs[$];
int unsigned adc_overlaps;

always @(posedge clk) begin
  if (rst_ret_n === 1'b1) begin
    if (adc_done === 1'b1 && adc_convs.size() != 0 && !adc_convs[adc_convs.size()-1].answered) begin
      adc_convs[adc_convs.size()-1].done = cycle;
      adc_convs[adc_convs.size()-1].data = int'(adc_data);
      adc_convs[adc_convs.size()-1].answered = 1'b1;
    end
    if (adc_start === 1'b1) begin
      if (adc_convs.size() != 0 && !adc_convs[adc_convs.size()-1].answered) adc_overlaps++;
      adc_convs.push_back('{cycle, 0, int'(adc_chan), 0, 1'b0});
    end
  end
end

// AHB PORT MONITOR
typedef struct {
  longint unsigned cycle;
  logic [31:0]     addr;
  logic [1:0]      trans;
  logic [2:0]      burst;
  int unsigned     idle_before;  // IDLE cycles seen before this address phase
} ahb_xfer_t;

ahb_xfer_t ahb_log[$];
int unsigned ahb_beats;
longint unsigned ahb_last_beat;
int unsigned ahb_idle;
bit ahb_data_phase;

always @(posedge clk) begin
  if (rst_ret_n !== 1'b1) begin
    ahb_data_phase = 1'b0;
  end else begin
    if (htrans === 2'b00) ahb_idle++;
    if (hready === 1'b1) begin
      if (ahb_data_phase && hresp === 1'b0) begin
        ahb_beats <= ahb_beats + 1;
        ahb_last_beat <= cycle;
      end
      ahb_data_phase = (htrans === 2'b10 || htrans === 2'b11);
      if (ahb_data_phase) ahb_log.push_back('{cycle, haddr, htrans, hburst, ahb_idle});
    end
  end
end

task automatic ahb_clear();
  ahb_log.delete();
  ahb_beats = 0;
  ahb_last_beat = 0;
  ahb_idle = 0;
endtask

// COMMON STEPS
// wait_quiet_start(): no conversion starts in the first 255 cycles after a reset
task automatic wait_quiet_start();
  if (cycle < por_rise_cycle + 300) clocks(int'(por_rise_cycle + 300 - cycle));
endtask

task automatic post_check_window(input string name);
  longint unsigned took;
  took = post_done_cycle - post_start_cycle;
  figure({name, "_post_cycles"}, took);
  check(took >= tlm.post_min && took <= tlm.post_max + 3, $sformatf(
        "%s: POST took %0d cycles, model allows %0d to %0d",
        name,
        took,
        tlm.post_min,
        tlm.post_max + 3
        ));
endtask

`include "test_sup.svh"
`include "test_img.svh"
`include "test_abort_points.svh"

// TEST SELECTION
task automatic run_test_eng(input string name, output bit found);
  found = 1'b0;
  fork
    `TB_TEST(sup_post_pass)
    `TB_TEST(sup_outliers)
    `TB_TEST(sup_rail_fail)
    `TB_TEST(sup_order)
    `TB_TEST(sup_adc_timeout)
    `TB_TEST(sup_monitor)
    `TB_TEST(sup_keyed_post)
    `TB_TEST(sup_stop)
    `TB_TEST(sup_reset_quiet)
    `TB_TEST(img_cases)
    `TB_TEST(img_throughput)
    `TB_TEST(img_errors)
    `TB_TEST(img_config)
    `TB_TEST(img_abort)
    `TB_TEST(img_post)
    `TB_TEST(post_img_supply)
    `TB_TEST(post_img_warm)
    `TB_TEST(sup_abort_point)
    `TB_TEST(img_abort_point)
    `TB_TEST(img_post_abort_point)
  join
endtask
