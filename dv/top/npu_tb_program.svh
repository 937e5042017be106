// Programs assembled by the testbench and written to LPDDR, included after npu_tb_harness.svh

function automatic fn_pkg::instr_t instr(fn_pkg::opcode_e op, logic [3:0] wait_mask,
                                         logic [3:0] signal_mask,
                                         logic [fn_pkg::OperandW-1:0] operands);
  fn_pkg::instr_t ins;
  ins.opcode = op;
  ins.wait_mask = wait_mask;
  ins.signal_mask = signal_mask;
  ins.operands = operands;
  return ins;
endfunction

// Two instructions to a 32-byte word, the first in the low half
task automatic write_program(addr_t base, fn_pkg::instr_t prog[$]);
  for (int i = 0; i < prog.size(); i += 2) begin
    fn_pkg::word_t word;
    word[127:0]   = prog[i];
    word[255:128] = (i + 1 < prog.size()) ? prog[i+1] : '0;
    u_lpddr.write_word(base + (i / 2) * 32, word);
  end
endtask
