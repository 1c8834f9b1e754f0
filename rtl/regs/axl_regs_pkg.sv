// -----------------------------------------------------------------------------------------------
// axl_regs_pkg -- definitions shared by the modules of the register block's core side.
// Function : the register select that the decode (axl_regs_dec) gives the register storage
//            (axl_regs_core) and the access kind of the selected register. Register groups in
//            their own modules (axl_regs_cnt, axl_regs_mnt, axl_regs_pf) have one select each.
// Latency  : none (definitions only).
// Handshake: none.
// -----------------------------------------------------------------------------------------------
package axl_regs_pkg;

  // Access kind of the decoded register
  typedef enum logic [1:0] {
    AXL_ACC_NONE,  // unmapped: PSLVERR
    AXL_ACC_RO,    // read only: write gives PSLVERR
    AXL_ACC_RW,    // read and byte-strobed write
    AXL_ACC_WO     // write side effect only, reads 0
  } axl_regs_acc_e;

  // Decoded register. A register group in its own module adds one value here, after the
  // existing ones: the list prefetcher's group at 0x200 to 0x2FF (axl_regs_lpf), the
  // bandwidth regulation group at 0x300 to 0x3FF (axl_regs_bw), the way power group at 0x400 to
  // 0x4FF (axl_regs_pwr) and the bank sparing status group at 0x500 to 0x53F (axl_regs_spare).
  typedef enum logic [4:0] {
    AXL_REG_NONE,
    AXL_REG_RO_CONST,   // ID, version, configuration, status, error log: read data only
    AXL_REG_CTRL,
    AXL_REG_HASH0,
    AXL_REG_HASH1,
    AXL_REG_QOS,
    AXL_REG_AGING,
    AXL_REG_SP_LO,
    AXL_REG_SP_HI,
    AXL_REG_PART_MASK,
    AXL_REG_ERR_CLEAR,
    AXL_REG_IRQ_STATUS,
    AXL_REG_IRQ_ENABLE,
    AXL_REG_IRQ_CLEAR,
    AXL_REG_ERR_INJ,
    AXL_REG_PF,         // PF_MSHR_RESERVE and PF_BOUNDARY (axl_regs_pf)
    AXL_REG_SCRUB,
    AXL_REG_COUNTER,    // event counters (axl_regs_cnt)
    AXL_REG_MNT,        // maintenance and SP_WAYS registers (axl_regs_mnt)
    AXL_REG_LPF,        // list prefetcher group, 0x200 to 0x2FF (axl_regs_lpf)
    AXL_REG_BW,         // bandwidth regulation group, 0x300 to 0x3FF (axl_regs_bw)
    AXL_REG_PWR,        // way power group, 0x400 to 0x4FF (axl_regs_pwr)
    AXL_REG_SPARE       // bank sparing status, 0x500 to 0x53F (axl_regs_spare)
  } axl_regs_sel_e;

endpackage
