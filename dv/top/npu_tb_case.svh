// Cases of the model's generators, included after npu_tb_harness.svh

string case_dir;

// The generator's options come comma-separated in one plusarg
task automatic make_case(string options, string generator = "gen_case.py");
  string command = {"python3 dv/model/", generator, " ", case_dir};
  int status;
  foreach (options[i]) begin
    if (options[i] == ",") options[i] = " ";
  end
  command = {command, " ", options};
  $display("%s", command);
  status = $system(command);
  if (status != 0) fail($sformatf("case generator exited with %0d", status));
endtask

task automatic load_images();
  if (u_lpddr.load_image({case_dir, "/lpddr.img"}) < 0) fail("no LPDDR image");
  if (u_nms.load_image({case_dir, "/nms.img"}) < 0) fail("no NMS image");
endtask

// Token counts at the end of the run and the run model's ACCEPTED, REJECTED, SQUASHES and STEPS
// (-1 where it gives none), from expect.txt, whose other keys are skipped
task automatic read_expected_counts(output int unsigned committed, output int unsigned generated,
                                    output int run_counts[4], output bit ok);
  int fd;
  string key;
  string line;
  committed = 0;
  generated = 0;
  run_counts = '{-1, -1, -1, -1};
  ok = 1'b0;
  fd = $fopen({case_dir, "/expect.txt"}, "r");
  if (fd == 0) begin
    fail("no expect.txt");
    return;
  end
  while ($fscanf(
      fd, "%s", key
  ) == 1) begin
    case (key)
      "committed": void'($fscanf(fd, "%d", committed));
      "generated": void'($fscanf(fd, "%d", generated));
      "accepted": void'($fscanf(fd, "%d", run_counts[0]));
      "rejected": void'($fscanf(fd, "%d", run_counts[1]));
      "squashes": void'($fscanf(fd, "%d", run_counts[2]));
      "steps": void'($fscanf(fd, "%d", run_counts[3]));
      default: void'($fgets(line, fd));
    endcase
  end
  $fclose(fd);
  ok = 1'b1;
endtask

// Register writes of a draft model from the case generator (draft1.txt, draft2.txt), without ARM
task automatic write_draft_registers(int number, output bit ok);
  int fd;
  logic [11:0] addr;
  logic [31:0] data;
  ok = 1'b0;
  fd = $fopen({case_dir, $sformatf("/draft%0d.txt", number)}, "r");
  if (fd == 0) begin
    fail($sformatf("no draft%0d.txt", number));
    return;
  end
  while ($fscanf(
      fd, "%h %h", addr, data
  ) == 2) begin
    host.write_ok(addr, data);
  end
  $fclose(fd);
  ok = 1'b1;
endtask

// Register writes (W address data) and polls (P address mask value). With skip_draft the
// accesses to context 1's bank are left out, for a draft program armed by the testbench itself.
task automatic apply_host_writes(string file, bit skip_draft = 1'b0);
  int fd;
  string kind;
  logic [11:0] addr;
  logic [31:0] data;
  fd = $fopen({case_dir, "/", file}, "r");
  if (fd == 0) begin
    fail({"cannot open ", case_dir, "/", file});
    return;
  end
  while ($fscanf(
      fd, "%s %h %h", kind, addr, data
  ) == 3) begin
    bit skip = skip_draft && addr >= 12'h400 && addr < 12'h600;
    if (kind == "W") begin
      if (!skip) host.write_ok(addr, data);
    end else if (kind == "P") begin
      logic [31:0] expected;
      bit met;
      void'($fscanf(fd, "%h", expected));
      if (skip) continue;
      host.poll(addr, data, expected, 200000, met);
      if (!met) fail($sformatf("register 0x%03h never reached 0x%0h", addr, expected));
    end else begin
      fail({"unknown host action ", kind});
    end
  end
  $fclose(fd);
endtask
