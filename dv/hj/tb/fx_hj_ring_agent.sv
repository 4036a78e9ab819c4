// Software side of the submission and completion rings

class fx_hj_ring_agent;
  fx_hj_axil_driver drv;
  fx_hj_axi_mem mem;
  fx_hj_mem_image shadow;
  virtual fx_hj_axi_if vif;

  bit [47:0] sq_base;
  bit [47:0] cq_base;
  int unsigned sq_log = 4;
  int unsigned cq_log = 4;

  longint unsigned posted_count;
  longint unsigned sq_head_seen;
  longint unsigned consumed;
  longint unsigned serial;
  bit hold_cq;
  bit polling;
  bit paused;
  bit writing;
  fx_hj_job seen[$];

  function new(fx_hj_axil_driver drv, fx_hj_axi_mem mem, fx_hj_mem_image shadow, virtual fx_hj_axi_if vif);
    this.drv = drv;
    this.mem = mem;
    this.shadow = shadow;
    this.vif = vif;
  endfunction

  // Bases and sizes with ENABLE at 0, then ENABLE
  // Sizes outside 1 to 12 are written as given and act as the nearest
  task configure(bit [47:0] sq_base, int unsigned sq_log, bit [47:0] cq_base, int unsigned cq_log);
    this.sq_base = sq_base;
    this.sq_log = sq_log < 1 ? 1 : sq_log > 12 ? 12 : sq_log;
    this.cq_base = cq_base;
    this.cq_log = cq_log < 1 ? 1 : cq_log > 12 ? 12 : cq_log;
    drv.write(fx_hj_regs::Ctrl, 0);
    wait_idle();
    drv.write(fx_hj_regs::SqBaseLo, sq_base[31:0]);
    drv.write(fx_hj_regs::SqBaseHi, {16'd0, sq_base[47:32]});
    drv.write(fx_hj_regs::SqSize, sq_log);
    drv.write(fx_hj_regs::CqBaseLo, cq_base[31:0]);
    drv.write(fx_hj_regs::CqBaseHi, {16'd0, cq_base[47:32]});
    drv.write(fx_hj_regs::CqSize, cq_log);
    enable();
    drv.expect_reg(fx_hj_regs::Ctrl, 1, 1, "ENABLE after ring set-up");
  endtask

  // BUSY stays up until the last completion's write response
  task wait_idle();
    bit [31:0] status;
    int unsigned polls = 0;
    forever begin
      drv.read(fx_hj_regs::Status, status);
      if (!(status & fx_hj_regs::Busy)) break;
      if (++polls > 1000) $fatal(1, "BUSY stayed set for 1,000 polls with ENABLE at 0");
      repeat (8) @(posedge vif.clk);
    end
  endtask

  // ENABLE from 0 to 1: every pointer back to 0 and the phase to 1
  task enable();
    // Old entries would show the phase of a new pass, so software clears the ring
    for (int i = 0; i < (1 << cq_log); i++) begin
      mem.image.set_beat(cq_base + 32 * i, '0);
      shadow.set_beat(cq_base + 32 * i, '0);
    end
    mem.ring_enabled(sq_base, sq_log, cq_base, cq_log);
    posted_count = 0;
    sq_head_seen = 0;
    consumed = 0;
    drv.write(fx_hj_regs::Ctrl, 1);
    paused = 0;
  endtask

  // No completion pick-up until the next enable, so no CQ_HEAD write meets a reset
  task pause();
    paused = 1;
    while (writing) @(posedge vif.clk);
  endtask

  task disable_ring();
    drv.write(fx_hj_regs::Ctrl, 0);
  endtask

  function fx_hj_job make_job(fx_hj_desc_t d);
    fx_hj_job job = new(d);
    job.serial = serial++;
    return job;
  endfunction

  // Descriptors into free slots, then one doorbell
  task post(fx_hj_job jobs[$], bit ring_doorbell = 1);
    int unsigned size = 1 << sq_log;
    foreach (jobs[i]) begin
      bit [511:0] bytes = fx_hj_pack_desc(jobs[i].desc);
      bit [47:0] addr;
      while (posted_count - sq_head_seen >= size - 1) begin
        bit [31:0] head;
        if (ring_doorbell) doorbell();
        repeat (8) @(posedge vif.clk);
        drv.read(fx_hj_regs::SqHead, head);
        sq_head_seen += (head - sq_head_seen % size) % size;
      end
      jobs[i].slot = posted_count % size;
      addr = sq_base + 64 * jobs[i].slot;
      mem.image.set_beat(addr, bytes[255:0]);
      mem.image.set_beat(addr + 32, bytes[511:256]);
      shadow.set_beat(addr, bytes[255:0]);
      shadow.set_beat(addr + 32, bytes[511:256]);
      mem.posted.push_back(jobs[i]);
      posted_count++;
    end
    if (ring_doorbell) doorbell();
  endtask

  task doorbell();
    if (mem.posted.size() == (1 << sq_log) - 1) fx_hj_cover::hit(CoverSubmissionFull);
    drv.write(fx_hj_regs::SqTail, 32'(posted_count % (1 << sq_log)));
  endtask

  // Completions found by their phase bit, returned to the engine as read
  task poll();
    polling = 1;
    forever begin
      int unsigned size = 1 << cq_log;
      bit [47:0] addr = cq_base + 32 * (consumed % size);
      bit [255:0] entry = mem.image.get_beat(addr);
      bit phase = 1'(((consumed >> cq_log) & 1) ^ 1);
      if (entry[48] == phase && !hold_cq && !paused && vif.rst_n === 1'b1) begin
        writing = 1;
        if (mem.cpl_issued - consumed == size) fx_hj_cover::hit(CoverHeadWriteFullRing);
        consumed++;
        mem.cq_released = consumed;
        drv.write(fx_hj_regs::CqHead, 32'(consumed % size));
        writing = 0;
      end else begin
        repeat (4) @(posedge vif.clk);
      end
    end
  endtask

  task release_held();
    int unsigned size = 1 << cq_log;
    forever begin
      bit [47:0] addr = cq_base + 32 * (consumed % size);
      bit [255:0] entry = mem.image.get_beat(addr);
      bit phase = 1'(((consumed >> cq_log) & 1) ^ 1);
      if (entry[48] != phase) break;
      consumed++;
    end
    if (mem.cpl_issued - mem.cq_released == size) fx_hj_cover::hit(CoverHeadWriteFullRing);
    mem.cq_released = consumed;
    drv.write(fx_hj_regs::CqHead, 32'(consumed % size));
  endtask
endclass
