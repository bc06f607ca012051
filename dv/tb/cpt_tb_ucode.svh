// Firmware interface of the ROM microcode and patch-image helpers

localparam int unsigned JobWl = 1;
localparam int unsigned JobRg = 2;
localparam int unsigned JobTrack = 6;

localparam int unsigned StateRunning = 1;
localparam int unsigned StateDone = 2;
localparam int unsigned StateFailed = 3;

localparam int unsigned WhyNoGrant = 1;
localparam int unsigned WhyNoTransition = 2;
localparam int unsigned WhyUnsupported = 3;
localparam int unsigned WhyRetry = 4;
localparam int unsigned WhyAbort = 5;
localparam int unsigned WhyHalted = 6;

localparam int unsigned ParamLaneMask = 7;
localparam int unsigned ParamBursts = 8;
localparam int unsigned ParamTaps = 9;
localparam int unsigned ParamTrainRow = 10;

localparam int unsigned ResWl = 8'h00;
localparam int unsigned ResProgress = 8'hF0;
localparam int unsigned TrainingGrantBound = 4096;

localparam int unsigned PhexWords = 548;
localparam int unsigned PhexCamBase = 4;
localparam int unsigned PhexImageBase = 36;

typedef logic [31:0] phex_t[PhexWords];

// Mode registers as the DRAM must end up. MR1 bit 7, MR3 bit 2 and MR6 bit 7 stay clear.
logic [13:0] mr_values[7] = '{14'h0A50, 14'h0301, 14'h0028, 14'h0000, 14'h0800, 14'h0400, 14'h0818};

task automatic load_phex(string name, output phex_t image, output bit ok);
  string path;
  path = $sformatf("%s/%s.phex", ucode_dir, name);
  for (int k = 0; k < PhexWords; k++) image[k] = 'x;
  $readmemh(path, image);
  ok = !$isunknown(image[0]) && !$isunknown(image[PhexWords-1]);
  if (!ok) tb_fail($sformatf("cannot read patch image %s", path));
endtask

function automatic int unsigned phex_words(phex_t image);
  return image[2];
endfunction

// CRC of a patch as the manager computes it: image words, then the CAM pairs
function automatic logic [31:0] phex_crc(phex_t image);
  logic [31:0] crc = 32'hFFFF_FFFF;
  int unsigned count = image[2];
  for (int k = 0; k < count && k < 512; k++) crc = crc32_word(crc, image[PhexImageBase+k]);
  for (int k = 0; k < 2 * CamEntries; k++) crc = crc32_word(crc, image[PhexCamBase+k]);
  return ~crc;
endfunction

// Write image, CAM and header into the shadow bank. expect_err applies to every write.
task automatic write_shadow(phex_t image, bit expect_err = 1'b0);
  int unsigned count = image[2];
  if (count > 512) count = 512;
  for (int k = 0; k < count; k++) begin
    u_apb.write(PatchImage0 + 16'(4 * k), image[PhexImageBase+k], expect_err);
  end
  for (int i = 0; i < CamEntries; i++) begin
    u_apb.write(PatchCamLo0 + 16'(8 * i), image[PhexCamBase+2*i], expect_err);
    u_apb.write(PatchCamHi0 + 16'(8 * i), image[PhexCamBase+2*i+1], expect_err);
  end
  u_apb.write(PatchVersion, image[0], expect_err);
  u_apb.write(PatchRomId, image[1], expect_err);
  u_apb.write(PatchWords, image[2], expect_err);
  u_apb.write(PatchCrc, image[3], expect_err);
endtask

// Poll IRQ_STATUS until one of the bits in mask is set
task automatic wait_irq_bits(logic [31:0] mask, longint bound, output logic [31:0] status, output bit seen);
  longint start = cycles;
  seen = 1'b0;
  status = '0;
  while (cycles - start < bound) begin
    u_apb.read(RegIrqStatus, status);
    if ((status & mask) != 0) begin
      seen = 1'b1;
      break;
    end
    wait_cycles(4);
  end
endtask

task automatic clear_irq(logic [31:0] bits);
  u_apb.write(RegIrqStatus, bits);
endtask

task automatic program_params(int unsigned lane_mask, int unsigned bursts, int unsigned start_tap,
                              int unsigned end_tap);
  for (int k = 0; k < 7; k++) u_apb.write(RegParam0 + 16'(4 * k), 32'(mr_values[k]));
  u_apb.write(RegParam0 + 16'(4 * ParamLaneMask), lane_mask);
  u_apb.write(RegParam0 + 16'(4 * ParamBursts), bursts);
  u_apb.write(RegParam0 + 16'(4 * ParamTaps), (end_tap << 8) | start_tap);
  u_apb.write(RegParam0 + 16'(4 * ParamTrainRow), 0);
endtask
