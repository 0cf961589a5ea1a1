// APB4 register driver

/* verilator coverage_off */

module tb_apb_driver #(
    parameter type apb_req_t = dnd_pkg::apb_req_t,
    parameter type apb_rsp_t = dnd_pkg::apb_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  longint   now_i,
    output apb_req_t apb_req_o,
    input  apb_rsp_t apb_rsp_i
);

  localparam int unsigned TIMEOUT_CYCLES = 64;

  typedef enum int {
    IDLE,
    SETUP,
    ACCESS
  } phase_e;

  // Strobes and protection of writes, set by the test
  logic [3:0] write_strobe = 4'hf;
  logic [2:0] protection = 3'b000;

  semaphore bus = new(1);
  phase_e phase = IDLE;
  bit start;
  bit done;
  bit request_write;
  int request_address;
  int request_wdata;
  int response_data;
  bit response_error;
  int waited;
  int transfers;
  longint last_setup;

  initial apb_req_o = '0;

  // Only this process drives the bus, once per edge, because updates made from several tasks in one
  // time step were seen to be lost
  always @(posedge clk_i or negedge rst_ni) begin
    apb_req_t drive;
    if (!rst_ni) begin
      apb_req_o <= '0;
      phase <= IDLE;
      if (start || phase != IDLE) begin
        start = 1'b0;
        response_error = 1'b1;
        done = 1'b1;
      end
    end else begin
      case (phase)
        IDLE: begin
          if (start) begin
            start = 1'b0;
            drive = '0;
            drive.psel = 1'b1;
            drive.pwrite = request_write;
            drive.paddr = request_address[dnd_pkg::APB_ADDR_W-1:0];
            drive.pwdata = request_wdata;
            drive.pstrb = request_write ? write_strobe : 4'h0;
            drive.pprot = protection;
            apb_req_o <= drive;
            last_setup <= now_i + 1;
            phase <= SETUP;
          end
        end
        SETUP: begin
          drive = apb_req_o;
          drive.penable = 1'b1;
          apb_req_o <= drive;
          waited = 0;
          phase <= ACCESS;
        end
        default: begin
          waited++;
          if (apb_rsp_i.pready || waited >= TIMEOUT_CYCLES) begin
            if (!apb_rsp_i.pready) $error("APB transfer at %h got no PREADY", request_address);

            // Flag unknown read data, which the two-state copy below would turn into zeros
            if (!request_write && $isunknown(apb_rsp_i.prdata)) begin
              $error("APB read of %h returned unknown bits %h", request_address, apb_rsp_i.prdata);
            end
            response_data = apb_rsp_i.prdata;
            response_error = apb_rsp_i.pslverr;
            apb_req_o <= '0;
            phase <= IDLE;
            transfers++;
            done = 1'b1;
          end
        end
      endcase
    end
  end

  // Run one transfer on a bus already held
  task automatic run_transfer(input bit write, input int address, input int wdata, output int rdata,
                              output bit error);
    request_write = write;
    request_address = address;
    request_wdata = wdata;
    done = 1'b0;
    start = 1'b1;
    wait (done);
    rdata = response_data;
    error = response_error;
  endtask

  // Run one transfer, setup then access phase
  task automatic transfer(input bit write, input int address, input int wdata, output int rdata,
                          output bit error);
    bus.get(1);
    run_transfer(write, address, wdata, rdata, error);
    bus.put(1);
  endtask

  // Write with its access phase in the given cycle, or as soon after it as the bus allows. The request
  // is raised at the falling edge two cycles ahead, so the rising edge that starts the setup phase always
  // sees it.
  task automatic write_in_cycle(input int address, input int data, input longint access_cycle);
    int rdata;
    bit error;
    bus.get(1);
    do @(negedge clk_i); while (now_i < access_cycle - 2);
    run_transfer(1'b1, address, data, rdata, error);
    bus.put(1);
    if (error) $error("APB write of %h to %h returned PSLVERR", data, address);
  endtask

  // Read with its setup phase in the given cycle, or as soon after it as the bus allows
  task automatic read_in_cycle(input int address, input longint setup_cycle, output int data);
    bit error;
    bus.get(1);
    do @(negedge clk_i); while (now_i < setup_cycle - 1);
    run_transfer(1'b0, address, 0, data, error);
    bus.put(1);
    if (error) $error("APB read of %h returned PSLVERR", address);
  endtask

  task automatic write(input int address, input int data);
    int rdata;
    bit error;
    transfer(1'b1, address, data, rdata, error);
    if (error) $error("APB write of %h to %h returned PSLVERR", data, address);
  endtask

  task automatic read(input int address, output int data);
    bit error;
    transfer(1'b0, address, 0, data, error);
    if (error) $error("APB read of %h returned PSLVERR", address);
  endtask

  // Requester keeps the access phase stable
  property stable_access;
    @(posedge clk_i) disable iff (!rst_ni)
    apb_req_o.psel && apb_req_o.penable && !apb_rsp_i.pready |=>
      $stable(apb_req_o.paddr) && $stable(apb_req_o.pwrite) && $stable(apb_req_o.pwdata);
  endproperty

  assert property (stable_access)
  else $error("APB access phase changed before PREADY");

endmodule
