// Partners that withhold for a long stretch, included in sph_tb_tests.svh

typedef enum int {
  STALL_READ_ADDRESS,
  STALL_ANSWER,
  STALL_SNOOP_CREDITS
} stall_e;

class HoldTests extends TopTests;

  // One fetch-shared at an idle slice while a partner withholds for
  // STALL cycles (70,000 unless told): memory keeps ARREADY low, the owner's
  // forward-done stays in the fabric, or the snoop link gets no credit back.
  // Withheld cycles do not count toward any hold-time bound, so no assertion
  // may fire, and the fetch must complete once the partner resumes.
  static task stall_fetch(stall_e kind);
    int cycles = plusarg_int("STALL", 70000);
    int owner = 1;
    int reader = 2;
    int burners[2] = '{3, 4};
    longint line = line_of(92 + int'(kind), 1);
    longint burn_line = line_of(92 + int'(kind), 2);
    int unsigned reads_before;

    if (kind != STALL_READ_ADDRESS) begin
      agent_op(owner, CMD_STORE, line);
      wait_quiet();
    end

    // The partner stops
    case (kind)
      STALL_READ_ADDRESS: u_mem.ar_hold = 1'b1;
      STALL_ANSWER: u_fabric.hold(CH_RSP_IN, owner);
      default: begin
        // Forwards between two writers spend every credit the slice holds
        u_fabric.withhold_credits(CH_SNP, 1'b1);
        for (int round = 0; u_fabric.snp_given > 0; round++) begin
          check(round < 64, $sformatf("the slice still holds %0d snoop credits", u_fabric.snp_given));
          agent_op(burners[round % 2], CMD_STORE, burn_line);
        end
        wait_all_idle();
        repeat (50) @(posedge clk);
      end
    endcase
    clear_watch(line);
    reads_before = u_mem.reads_accepted;
    command(reader, CMD_START_LOAD, line);
    wait_agent(reader);
    repeat (cycles) @(posedge clk);

    // Still waiting for the partner
    case (kind)
      STALL_READ_ADDRESS: begin
        check(arvalid === 1'b1 && u_mem.reads_accepted == reads_before, "no read waits on AR during the stall");
        check(completions_to(reader) == 0, "the fetch completed with its read held on AR");
      end
      STALL_ANSWER: begin
        check(u_fabric.pending(CH_RSP_IN, owner, -1, int'(RIN_FWD_DONE)) == 1,
              "the owner's forward-done is not held in the fabric");
        check(completions_to(reader) == 1, "the fetch got no forward from the owner");
      end
      default: begin
        check(snoops_total() == 0, $sformatf("%0d snoops left with no credit", snoops_total()));
        check(completions_to(reader) == 0, "the fetch completed with its snoop held for credits");
      end
    endcase
    $display("%s: fetch of line 0x%0h waited %0d cycles on a stalled partner", test_name, line, cycles);

    // The partner resumes
    u_mem.ar_hold = 1'b0;
    u_fabric.release_hold(CH_RSP_IN, owner);
    u_fabric.withhold_credits(CH_SNP, 1'b0);
    wait_quiet();
    check(completions_to(reader) == 1, $sformatf("the fetch got %0d completions", completions_to(reader)));
    if (kind == STALL_READ_ADDRESS) begin
      expect_state(reader, line, ST_E);
    end else begin
      expect_state(reader, line, ST_S);
      expect_state(owner, line, ST_O);
      check(snoops_total() == 1 && snoops_to(owner) == 1,
            $sformatf("%0d snoops, %0d to the owner", snoops_total(), snoops_to(owner)));
    end

    // The line is served as usual afterwards
    agent_op(5, CMD_STORE, line);
    expect_state(5, line, ST_M);
    expect_state(reader, line, ST_I);
    agent_op(reader, CMD_LOAD, line);
  endtask

endclass

`SPH_TB_TEST("stall_read_address", HoldTests::stall_fetch(STALL_READ_ADDRESS))
`SPH_TB_TEST("stall_snoop_answer", HoldTests::stall_fetch(STALL_ANSWER))
`SPH_TB_TEST("stall_snoop_credits", HoldTests::stall_fetch(STALL_SNOOP_CREDITS))
