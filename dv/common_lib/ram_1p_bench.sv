// Random traffic and a reference array for one fn_ram_1p instance

module ram_1p_bench #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output logic done_o
);

  localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH);

  logic request, write;
  logic [ADDRESS_WIDTH-1:0] address;
  logic [WIDTH-1:0] write_data, read_data;

  fn_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (request),
      .write_i     (write),
      .address_i   (address),
      .write_data_i(write_data),
      .read_data_o (read_data)
  );

  logic [WIDTH-1:0] model[logic [ADDRESS_WIDTH-1:0]];
  logic [WIDTH-1:0] expected;
  bit expected_known = 1'b0;
  bit expected_written = 1'b0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int index = 0; index < WIDTH; index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Reads are checked the cycle after, and the output holds until the next read
  task automatic check_output();
    if (!expected_known) return;
    if (expected_written) begin
      if (read_data !== expected) begin
        errors_o++;
        $error("%m: read %h expected %h", read_data, expected);
      end
    end else begin
`ifndef VERILATOR
      if (!$isunknown(read_data)) begin
        errors_o++;
        $error("%m: read of an unwritten word gave %h", read_data);
      end
`endif
    end
  endtask

  initial begin
    errors_o = 0;
    done_o = 1'b0;
    request = 1'b0;
    write = 1'b0;
    address = '0;
    write_data = '0;
    @(posedge rst_ni);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk_i);
      check_output();
      request = $urandom_range(0, 9) < 8;
      write = $urandom_range(0, 1) == 1;
      // Favour a few addresses so reads often find written words
      address = $urandom_range(0, 3) == 0 ? ADDRESS_WIDTH'($urandom) :
          ADDRESS_WIDTH'($urandom_range(0, 15) * (DEPTH / 16) + $urandom_range(0, 1));
      write_data = random_word();
      if (request && write) begin
        model[address] = write_data;
      end else if (request) begin
        expected_known = 1'b1;
        expected_written = model.exists(address);
        expected = expected_written ? model[address] : 'x;
      end
    end
    @(negedge clk_i);
    check_output();
    request = 1'b0;
    done_o  = 1'b1;
  end

endmodule
