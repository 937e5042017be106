// Random traffic and a reference array for one fn_ram_1r1w instance

module ram_1r1w_bench #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 128,
    parameter int unsigned OPERATIONS = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output int   errors_o,
    output int   collisions_o,
    output logic done_o
);

  localparam int unsigned ADDRESS_WIDTH = $clog2(DEPTH);

  logic write_enable, read_enable;
  logic [ADDRESS_WIDTH-1:0] write_address, read_address;
  logic [WIDTH-1:0] write_data, read_data;

  fn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (write_enable),
      .write_address_i(write_address),
      .write_data_i   (write_data),
      .read_enable_i  (read_enable),
      .read_address_i (read_address),
      .read_data_o    (read_data)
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

  function automatic logic [ADDRESS_WIDTH-1:0] random_address();
    return $urandom_range(0, 3) == 0 ? ADDRESS_WIDTH'($urandom) :
        ADDRESS_WIDTH'($urandom_range(0, 15) * (DEPTH / 16) + $urandom_range(0, 1));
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
    collisions_o = 0;
    done_o = 1'b0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_address = '0;
    read_address = '0;
    write_data = '0;
    @(posedge rst_ni);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk_i);
      check_output();
      write_enable = $urandom_range(0, 9) < 6;
      read_enable = $urandom_range(0, 9) < 6;
      write_address = random_address();
      read_address = $urandom_range(0, 4) == 0 ? write_address : random_address();
      write_data = random_word();

      // The word read holds through the whole next cycle, also once a new read is presented,
      // since a reader takes it at the clock edge that ends that cycle
      #1 check_output();

      // A read of the word written in the same cycle returns the old word
      if (read_enable) begin
        expected_known = 1'b1;
        expected_written = model.exists(read_address);
        expected = expected_written ? model[read_address] : 'x;
        if (write_enable && write_address == read_address) collisions_o++;
      end
      if (write_enable) begin
        model[write_address] = write_data;
      end
    end
    @(negedge clk_i);
    check_output();
    write_enable = 1'b0;
    read_enable = 1'b0;
    done_o = 1'b1;
  end

endmodule
