/* Batz-GNSS register map, offsets relative to the block's APB base */
#ifndef BZ_GNSS_REGS_H
#define BZ_GNSS_REGS_H

/* Global */
#define BZ_ID_OFFSET                                0x000u
#define BZ_VERSION_OFFSET                           0x004u
#define BZ_CONFIG_OFFSET                            0x008u
#define BZ_IRQ_STATUS_OFFSET                        0x010u
#define BZ_IRQ_ENABLE_OFFSET                        0x014u
#define BZ_STATUS_OFFSET                            0x020u

#define BZ_ID_VALUE                                 0x425A4753u
#define BZ_VERSION_VALUE                            0x00000100u

#define BZ_CONFIG_SLICES_SHIFT                      0u
#define BZ_CONFIG_SLICES_MASK                       0x0000000Fu
#define BZ_CONFIG_CHANNELS_PER_SLICE_SHIFT          4u
#define BZ_CONFIG_CHANNELS_PER_SLICE_MASK           0x00000FF0u
#define BZ_CONFIG_RING_BLOCKS_SHIFT                 12u
#define BZ_CONFIG_RING_BLOCKS_MASK                  0x000FF000u
#define BZ_CONFIG_SAMPLE_FIFO_DEPTH_SHIFT           20u
#define BZ_CONFIG_SAMPLE_FIFO_DEPTH_MASK            0x0FF00000u

/* IRQ_STATUS bits, IRQ_ENABLE uses the same positions */
#define BZ_IRQ_STATUS_OVERFLOW_SHIFT                0u
#define BZ_IRQ_STATUS_OVERFLOW_MASK                 0x00000001u
#define BZ_IRQ_STATUS_TIME_LOST_SHIFT               1u
#define BZ_IRQ_STATUS_TIME_LOST_MASK                0x00000002u
#define BZ_IRQ_STATUS_AGC_DONE_SHIFT                2u
#define BZ_IRQ_STATUS_AGC_DONE_MASK                 0x00000004u
#define BZ_IRQ_STATUS_SYNC_DONE_SHIFT               3u
#define BZ_IRQ_STATUS_SYNC_DONE_MASK                0x00000008u
#define BZ_IRQ_STATUS_SYNC_UNARMED_SHIFT            4u
#define BZ_IRQ_STATUS_SYNC_UNARMED_MASK             0x00000010u
#define BZ_IRQ_STATUS_EPOCH_LOST_SHIFT              5u
#define BZ_IRQ_STATUS_EPOCH_LOST_MASK               0x00000020u
#define BZ_IRQ_STATUS_SAMPLE_RESET_SHIFT            6u
#define BZ_IRQ_STATUS_SAMPLE_RESET_MASK             0x00000040u
#define BZ_IRQ_STATUS_BLOCK_LOST_SHIFT              7u
#define BZ_IRQ_STATUS_BLOCK_LOST_MASK               0x00000080u
#define BZ_IRQ_STATUS_CMD_REJECTED_SHIFT            8u
#define BZ_IRQ_STATUS_CMD_REJECTED_MASK             0x00000100u
#define BZ_IRQ_STATUS_LATE_UPDATE_SHIFT             9u
#define BZ_IRQ_STATUS_LATE_UPDATE_MASK              0x00000200u
#define BZ_IRQ_STATUS_CHANNEL_STOPPED_SHIFT         10u
#define BZ_IRQ_STATUS_CHANNEL_STOPPED_MASK          0x00000400u
#define BZ_IRQ_STATUS_LOCK_LOST_SHIFT               11u
#define BZ_IRQ_STATUS_LOCK_LOST_MASK                0x00000800u
#define BZ_IRQ_STATUS_MEAS_WRITTEN_SHIFT            12u
#define BZ_IRQ_STATUS_MEAS_WRITTEN_MASK             0x00001000u
#define BZ_IRQ_STATUS_RECORD_DROPPED_SHIFT          13u
#define BZ_IRQ_STATUS_RECORD_DROPPED_MASK           0x00002000u
#define BZ_IRQ_STATUS_AXI_ERROR_SHIFT               14u
#define BZ_IRQ_STATUS_AXI_ERROR_MASK                0x00004000u
#define BZ_IRQ_STATUS_SYNC_LOST_SHIFT               15u
#define BZ_IRQ_STATUS_SYNC_LOST_MASK                0x00008000u
#define BZ_IRQ_STATUS_ACQ_DONE_SHIFT                16u
#define BZ_IRQ_STATUS_ACQ_DONE_MASK                 0x00010000u
#define BZ_IRQ_STATUS_ALL_MASK                      0x0001FFFFu

/* MEAS_WRITTEN drives irq_meas_o only, every other bit irq_o */
#define BZ_IRQ_MEAS_MASK                            BZ_IRQ_STATUS_MEAS_WRITTEN_MASK

#define BZ_STATUS_FIFO_OPEN_SHIFT                   0u
#define BZ_STATUS_FIFO_OPEN_MASK                    0x00000001u
#define BZ_STATUS_TIME_LOST_SHIFT                   1u
#define BZ_STATUS_TIME_LOST_MASK                    0x00000002u
#define BZ_STATUS_SYNC_ARMED_SHIFT                  2u
#define BZ_STATUS_SYNC_ARMED_MASK                   0x00000004u
#define BZ_STATUS_SYNC_SEND_PENDING_SHIFT           3u
#define BZ_STATUS_SYNC_SEND_PENDING_MASK            0x00000008u
#define BZ_STATUS_TIMER_RUNNING_SHIFT               4u
#define BZ_STATUS_TIMER_RUNNING_MASK                0x00000010u

/* Sample input */
#define BZ_SI_CTRL_OFFSET                           0x100u
#define BZ_AGC_WINDOW_OFFSET                        0x104u
#define BZ_EPOCH_CTRL_OFFSET                        0x108u
#define BZ_EPOCH_PERIOD_OFFSET                      0x10Cu
#define BZ_SYNC_CTRL_OFFSET                         0x110u
#define BZ_SYNC_VALUE_LO_OFFSET                     0x114u
#define BZ_SYNC_VALUE_HI_OFFSET                     0x118u
#define BZ_SAMPLE_COUNT_LO_OFFSET                   0x120u
#define BZ_SAMPLE_COUNT_HI_OFFSET                   0x124u
#define BZ_INDEX_OFFSET_LO_OFFSET                   0x128u
#define BZ_INDEX_OFFSET_HI_OFFSET                   0x12Cu
#define BZ_SYNC_INDEX_LO_OFFSET                     0x130u
#define BZ_SYNC_INDEX_HI_OFFSET                     0x134u
#define BZ_PREV_OFFSET_LO_OFFSET                    0x138u
#define BZ_PREV_OFFSET_HI_OFFSET                    0x13Cu
#define BZ_DROPPED_SAMPLES_OFFSET                   0x140u
#define BZ_GAP_EVENTS_OFFSET                        0x144u
#define BZ_BLANKED_SAMPLES_OFFSET                   0x148u
#define BZ_EPOCHS_OFFSET                            0x14Cu
#define BZ_HIST_I_OFFSET(k)                         (0x180u + 4u * (unsigned)(k))
#define BZ_HIST_Q_OFFSET(k)                         (0x1C0u + 4u * (unsigned)(k))
#define BZ_HIST_BINS                                9u

#define BZ_SI_CTRL_DC_EN_SHIFT                      0u
#define BZ_SI_CTRL_DC_EN_MASK                       0x00000001u
#define BZ_SI_CTRL_DC_SHIFT_SHIFT                   4u
#define BZ_SI_CTRL_DC_SHIFT_MASK                    0x000000F0u
#define BZ_SI_CTRL_BLANK_EN_SHIFT                   8u
#define BZ_SI_CTRL_BLANK_EN_MASK                    0x00000100u
#define BZ_SI_CTRL_BLANK_THRESHOLD_SHIFT            12u
#define BZ_SI_CTRL_BLANK_THRESHOLD_MASK             0x0000F000u
#define BZ_SI_CTRL_BLANK_PRE_SHIFT                  16u
#define BZ_SI_CTRL_BLANK_PRE_MASK                   0x00070000u
#define BZ_SI_CTRL_BLANK_HOLD_SHIFT                 24u
#define BZ_SI_CTRL_BLANK_HOLD_MASK                  0xFF000000u

#define BZ_AGC_WINDOW_SAMPLES_SHIFT                 0u
#define BZ_AGC_WINDOW_SAMPLES_MASK                  0x00FFFFFFu

#define BZ_EPOCH_CTRL_TIMER_EN_SHIFT                0u
#define BZ_EPOCH_CTRL_TIMER_EN_MASK                 0x00000001u
#define BZ_EPOCH_CTRL_INTERNAL_SHIFT                1u
#define BZ_EPOCH_CTRL_INTERNAL_MASK                 0x00000002u

#define BZ_EPOCH_PERIOD_RESET                       75000u
#define BZ_EPOCH_PERIOD_MIN                         128u

#define BZ_SYNC_CTRL_ARM_SHIFT                      0u
#define BZ_SYNC_CTRL_ARM_MASK                       0x00000001u
#define BZ_SYNC_CTRL_DISARM_SHIFT                   1u
#define BZ_SYNC_CTRL_DISARM_MASK                    0x00000002u
#define BZ_SYNC_CTRL_SEND_SHIFT                     2u
#define BZ_SYNC_CTRL_SEND_MASK                      0x00000004u

/* Block buffer */
#define BZ_BB_STATUS_OFFSET                         0x200u
#define BZ_LOST_BLOCKS_OFFSET                       0x204u

#define BZ_BB_STATUS_OCCUPANCY_SHIFT                0u
#define BZ_BB_STATUS_OCCUPANCY_MASK                 0x0000000Fu

/* Scheduler */
#define BZ_SCHED_BASE                               0x00300u
#define BZ_SCHED_SIZE                               0x00100u
#define BZ_SCHED_STATUS_OFFSET                      0x300u
#define BZ_ROUND_BLOCK_LO_OFFSET                    0x304u
#define BZ_ROUND_BLOCK_HI_OFFSET                    0x308u
#define BZ_ROUNDS_OFFSET                            0x30Cu
#define BZ_COAST_ROUNDS_OFFSET                      0x310u
#define BZ_ROUND_CYCLES_MAX_OFFSET                  0x314u

#define BZ_SCHED_STATUS_LATE_UPDATE_SHIFT           0u
#define BZ_SCHED_STATUS_LATE_UPDATE_MASK            0x00000001u
#define BZ_SCHED_STATUS_QUEUE_OVERFLOW_SHIFT        1u
#define BZ_SCHED_STATUS_QUEUE_OVERFLOW_MASK         0x00000002u
#define BZ_SCHED_STATUS_QUEUED_SHIFT                4u
#define BZ_SCHED_STATUS_QUEUED_MASK                 0x000000F0u

#define BZ_ROUND_CYCLES_LIMIT                       420u

/* Channel shadow registers, one block per channel */
#define BZ_NUM_CHANNELS                             48u
#define BZ_CHAN_SHADOW_BASE                         0x04000u
#define BZ_CHAN_SHADOW_STRIDE                       0x80u
#define BZ_CHAN_SHADOW_SIZE                         (BZ_CHAN_SHADOW_STRIDE * BZ_NUM_CHANNELS)
#define BZ_CHAN_OFFSET(c, reg)                      (BZ_CHAN_SHADOW_BASE + BZ_CHAN_SHADOW_STRIDE * (unsigned)(c) + (reg))

#define BZ_CHAN_CODE                                0x00u
#define BZ_CHAN_RAM_BASE                            0x04u
#define BZ_CHAN_DATA_LFSR_TAPS                      0x08u
#define BZ_CHAN_DATA_LFSR_INIT                      0x0Cu
#define BZ_CHAN_PILOT_LFSR_TAPS                     0x10u
#define BZ_CHAN_PILOT_LFSR_INIT                     0x14u
#define BZ_CHAN_LFSR_STAGES                         0x18u
#define BZ_CHAN_DATA_SUBCARRIER                     0x1Cu
#define BZ_CHAN_PILOT_SUBCARRIER                    0x20u
#define BZ_CHAN_SPACING                             0x24u
#define BZ_CHAN_CARRIER_RATE                        0x28u
#define BZ_CHAN_CODE_RATE_LO                        0x2Cu
#define BZ_CHAN_CODE_RATE_HI                        0x30u
#define BZ_CHAN_CARRIER_PHASE                       0x34u
#define BZ_CHAN_CODE_CHIP                           0x38u
#define BZ_CHAN_CODE_FRACTION                       0x3Cu
#define BZ_CHAN_INTEGRATION                         0x40u
#define BZ_CHAN_SYNC                                0x44u
#define BZ_CHAN_TARGET_BLOCK                        0x48u
#define BZ_CHAN_COMMAND                             0x4Cu
#define BZ_CHAN_STATUS                              0x50u
#define BZ_CHAN_DATA_LFSR_STATE                     0x54u
#define BZ_CHAN_PILOT_LFSR_STATE                    0x58u

#define BZ_CODE_LENGTH_SHIFT                        0u
#define BZ_CODE_LENGTH_MASK                         0x00003FFFu
#define BZ_CODE_DATA_LFSR_SHIFT                     16u
#define BZ_CODE_DATA_LFSR_MASK                      0x00010000u
#define BZ_CODE_PILOT_LFSR_SHIFT                    17u
#define BZ_CODE_PILOT_LFSR_MASK                     0x00020000u
#define BZ_CODE_LENGTH_MIN                          128u
#define BZ_CODE_LENGTH_MAX                          16383u

#define BZ_RAM_BASE_DATA_SHIFT                      0u
#define BZ_RAM_BASE_DATA_MASK                       0x00001FFFu
#define BZ_RAM_BASE_PILOT_SHIFT                     16u
#define BZ_RAM_BASE_PILOT_MASK                      0x1FFF0000u

/* LFSR taps, initial states and states: register A low, register B high */
#define BZ_LFSR_A_SHIFT                             0u
#define BZ_LFSR_A_MASK                              0x0000FFFFu
#define BZ_LFSR_B_SHIFT                             16u
#define BZ_LFSR_B_MASK                              0xFFFF0000u

/* Stages minus one */
#define BZ_LFSR_STAGES_DATA_A_SHIFT                 0u
#define BZ_LFSR_STAGES_DATA_A_MASK                  0x0000000Fu
#define BZ_LFSR_STAGES_DATA_B_SHIFT                 4u
#define BZ_LFSR_STAGES_DATA_B_MASK                  0x000000F0u
#define BZ_LFSR_STAGES_PILOT_A_SHIFT                8u
#define BZ_LFSR_STAGES_PILOT_A_MASK                 0x00000F00u
#define BZ_LFSR_STAGES_PILOT_B_SHIFT                12u
#define BZ_LFSR_STAGES_PILOT_B_MASK                 0x0000F000u

#define BZ_SUBCARRIER_BPSK                          0x00000000u
#define BZ_SUBCARRIER_BOC11                         0xFFFF0000u

/* Tap offsets in 1/32 chip */
#define BZ_SPACING_DATA_EL_SHIFT                    0u
#define BZ_SPACING_DATA_EL_MASK                     0x0000007Fu
#define BZ_SPACING_PILOT_EL_SHIFT                   8u
#define BZ_SPACING_PILOT_EL_MASK                    0x00007F00u
#define BZ_SPACING_PILOT_WIDE_SHIFT                 16u
#define BZ_SPACING_PILOT_WIDE_MASK                  0x007F0000u
#define BZ_SPACING_MAX                              64u

#define BZ_CODE_RATE_HI_SHIFT                       0u
#define BZ_CODE_RATE_HI_MASK                        0x000000FFu

#define BZ_CODE_CHIP_SHIFT                          0u
#define BZ_CODE_CHIP_MASK                           0x00003FFFu

#define BZ_INTEGRATION_DATA_LENGTH_SHIFT            0u
#define BZ_INTEGRATION_DATA_LENGTH_MASK             0x0000001Fu
#define BZ_INTEGRATION_PILOT_LENGTH_SHIFT           8u
#define BZ_INTEGRATION_PILOT_LENGTH_MASK            0x00001F00u
#define BZ_INTEGRATION_DATA_SECONDARY_LENGTH_SHIFT  16u
#define BZ_INTEGRATION_DATA_SECONDARY_LENGTH_MASK   0x00FF0000u
#define BZ_INTEGRATION_PILOT_SECONDARY_LENGTH_SHIFT 24u
#define BZ_INTEGRATION_PILOT_SECONDARY_LENGTH_MASK  0xFF000000u
#define BZ_INTEGRATION_LENGTH_MIN                   1u
#define BZ_INTEGRATION_LENGTH_MAX                   20u
#define BZ_SECONDARY_LENGTH_MAX                     128u

#define BZ_SYNC_PILOT_INDEX_SHIFT                   0u
#define BZ_SYNC_PILOT_INDEX_MASK                    0x0000007Fu
#define BZ_SYNC_PILOT_POLARITY_SHIFT                8u
#define BZ_SYNC_PILOT_POLARITY_MASK                 0x00000100u
#define BZ_SYNC_DATA_INDEX_SHIFT                    16u
#define BZ_SYNC_DATA_INDEX_MASK                     0x007F0000u
#define BZ_SYNC_DATA_POLARITY_SHIFT                 24u
#define BZ_SYNC_DATA_POLARITY_MASK                  0x01000000u

#define BZ_COMMAND_OPCODE_SHIFT                     0u
#define BZ_COMMAND_OPCODE_MASK                      0x00000007u
#define BZ_COMMAND_OFFSET_SHIFT                     8u
#define BZ_COMMAND_OFFSET_MASK                      0x00003F00u

#define BZ_OPCODE_START                             1u
#define BZ_OPCODE_STOP                              2u
#define BZ_OPCODE_SETTINGS                          3u
#define BZ_OPCODE_RATES                             4u
#define BZ_OPCODE_SYNC                              5u

#define BZ_CHAN_STATUS_ACTIVE_SHIFT                 0u
#define BZ_CHAN_STATUS_ACTIVE_MASK                  0x00000001u
#define BZ_CHAN_STATUS_PENDING_SHIFT                1u
#define BZ_CHAN_STATUS_PENDING_MASK                 0x00000002u
#define BZ_CHAN_STATUS_LAST_RESULT_SHIFT            4u
#define BZ_CHAN_STATUS_LAST_RESULT_MASK             0x00000070u
#define BZ_CHAN_STATUS_GENERATION_SHIFT             8u
#define BZ_CHAN_STATUS_GENERATION_MASK              0x00000F00u
#define BZ_CHAN_STATUS_SYNCED_SHIFT                 12u
#define BZ_CHAN_STATUS_SYNCED_MASK                  0x00001000u
#define BZ_CHAN_STATUS_SYNC_LOST_SHIFT              13u
#define BZ_CHAN_STATUS_SYNC_LOST_MASK               0x00002000u

#define BZ_RESULT_NONE                              0u
#define BZ_RESULT_APPLIED                           1u
#define BZ_RESULT_LATE                              2u
#define BZ_RESULT_BUSY                              3u
#define BZ_RESULT_INACTIVE                          4u
#define BZ_RESULT_TIME_LOST                         5u
#define BZ_RESULT_START_LOST                        6u

/* Secondary patterns: words 0 to 3 data, 4 to 7 pilot */
#define BZ_PATTERN_BASE                             0x06000u
#define BZ_PATTERN_STRIDE                           0x20u
#define BZ_PATTERN_SIZE                             (BZ_PATTERN_STRIDE * BZ_NUM_CHANNELS)
#define BZ_PATTERN_OFFSET(c, w)                     (BZ_PATTERN_BASE + BZ_PATTERN_STRIDE * (unsigned)(c) + 4u * (unsigned)(w))
#define BZ_PATTERN_DATA_WORD                        0u
#define BZ_PATTERN_PILOT_WORD                       4u
#define BZ_PATTERN_WORDS                            8u

/* Code RAM, write-only, bit j of word w is chip 32w + j */
#define BZ_CODE_RAM_BASE                            0x10000u
#define BZ_CODE_RAM_STRIDE                          0x400u
#define BZ_CODE_RAM_SIZE                            (BZ_CODE_RAM_STRIDE * BZ_NUM_CHANNELS)
#define BZ_CODE_RAM_OFFSET(c, w)                    (BZ_CODE_RAM_BASE + BZ_CODE_RAM_STRIDE * (unsigned)(c) + 4u * (unsigned)(w))
#define BZ_CODE_RAM_CHIPS                           8192u
#define BZ_CODE_RAM_WORDS                           256u

/* Unit ranges */
#define BZ_LOOP_BASE                                0x00400u
#define BZ_LOOP_SIZE                                0x00100u
#define BZ_ACQ_BASE                                 0x00500u
#define BZ_ACQ_SIZE                                 0x00100u
#define BZ_MEAS_BASE                                0x00600u
#define BZ_MEAS_SIZE                                0x00100u
#define BZ_DMA_BASE                                 0x00700u
#define BZ_DMA_SIZE                                 0x00100u
#define BZ_SYNC_BASE                                0x00800u
#define BZ_SYNC_SIZE                                0x00100u

/* Loop processor */
#define BZ_LOOP_UPDATES_OFFSET                      0x400u
#define BZ_LOOP_HELD_OFFSET                         0x404u
#define BZ_LOOP_LOCK_LOST_OFFSET                    0x408u

/* Channel loop registers, one block per channel */
#define BZ_LOOP_CHAN_BASE                           0x08000u
#define BZ_LOOP_CHAN_STRIDE                         0x40u
#define BZ_LOOP_CHAN_SIZE                           (BZ_LOOP_CHAN_STRIDE * BZ_NUM_CHANNELS)
#define BZ_LOOP_CHAN_OFFSET(c, reg)                 (BZ_LOOP_CHAN_BASE + BZ_LOOP_CHAN_STRIDE * (unsigned)(c) + (reg))

#define BZ_LOOP_CTRL                                0x00u
#define BZ_LOOP_PLL_K1                              0x04u
#define BZ_LOOP_PLL_K2                              0x08u
#define BZ_LOOP_PLL_K3                              0x0Cu
#define BZ_LOOP_FLL_K1                              0x10u
#define BZ_LOOP_FLL_K2                              0x14u
#define BZ_LOOP_DLL_K1                              0x18u
#define BZ_LOOP_DLL_K2                              0x1Cu
#define BZ_LOOP_AID_RATIO                           0x20u
#define BZ_LOOP_EXT_AIDING                          0x24u
#define BZ_LOOP_LOCK_THRESH                         0x28u
#define BZ_LOOP_CN0_THRESH                          0x2Cu
#define BZ_LOOP_STATUS                              0x30u
#define BZ_LOOP_RATE                                0x34u
#define BZ_LOOP_CODE_RATE_LO                        0x38u
#define BZ_LOOP_CODE_RATE_HI                        0x3Cu

#define BZ_LOOP_CTRL_ENABLE_SHIFT                   0u
#define BZ_LOOP_CTRL_ENABLE_MASK                    0x00000001u
#define BZ_LOOP_CTRL_PILOT_SHIFT                    1u
#define BZ_LOOP_CTRL_PILOT_MASK                     0x00000002u
#define BZ_LOOP_CTRL_CODE_DISC_SHIFT                2u
#define BZ_LOOP_CTRL_CODE_DISC_MASK                 0x0000000Cu
#define BZ_LOOP_CTRL_PLL_THIRD_SHIFT                4u
#define BZ_LOOP_CTRL_PLL_THIRD_MASK                 0x00000010u
#define BZ_LOOP_CTRL_FLL_EN_SHIFT                   5u
#define BZ_LOOP_CTRL_FLL_EN_MASK                    0x00000020u
#define BZ_LOOP_CTRL_DLL_SECOND_SHIFT               6u
#define BZ_LOOP_CTRL_DLL_SECOND_MASK                0x00000040u
#define BZ_LOOP_CTRL_CARRIER_AIDING_SHIFT           7u
#define BZ_LOOP_CTRL_CARRIER_AIDING_MASK            0x00000080u
#define BZ_LOOP_CTRL_LOCK_K_SHIFT                   8u
#define BZ_LOOP_CTRL_LOCK_K_MASK                    0x00000F00u
#define BZ_LOOP_CTRL_CN0_K_SHIFT                    12u
#define BZ_LOOP_CTRL_CN0_K_MASK                     0x0000F000u
#define BZ_LOOP_CTRL_CN0_M_SHIFT                    16u
#define BZ_LOOP_CTRL_CN0_M_MASK                     0x00030000u
#define BZ_LOOP_CTRL_CN0_BIT_SHIFT                  18u
#define BZ_LOOP_CTRL_CN0_BIT_MASK                   0x007C0000u

#define BZ_CODE_DISC_EARLY_LATE                     0u
#define BZ_CODE_DISC_HRC                            1u
#define BZ_CODE_DISC_DOT                            2u

/* Every gain word: PLL_K*, FLL_K*, DLL_K* */
#define BZ_LOOP_GAIN_SHIFT                          0u
#define BZ_LOOP_GAIN_MASK                           0x0001FFFFu
#define BZ_LOOP_GAIN_EXP_SHIFT                      24u
#define BZ_LOOP_GAIN_EXP_MASK                       0x1F000000u

#define BZ_LOOP_AID_RATIO_SHIFT                     0u
#define BZ_LOOP_AID_RATIO_MASK                      0x0003FFFFu
#define BZ_LOOP_LOCK_THRESH_PHASE_SHIFT             0u
#define BZ_LOOP_LOCK_THRESH_PHASE_MASK              0x0000FFFFu
#define BZ_LOOP_LOCK_THRESH_FREQ_SHIFT              16u
#define BZ_LOOP_LOCK_THRESH_FREQ_MASK               0xFFFF0000u
#define BZ_LOOP_CN0_THRESH_SHIFT                    0u
#define BZ_LOOP_CN0_THRESH_MASK                     0x0000FFFFu

#define BZ_LOOP_STATUS_PHASE_LOCK_SHIFT             0u
#define BZ_LOOP_STATUS_PHASE_LOCK_MASK              0x00000001u
#define BZ_LOOP_STATUS_FREQ_LOCK_SHIFT              1u
#define BZ_LOOP_STATUS_FREQ_LOCK_MASK               0x00000002u
#define BZ_LOOP_STATUS_CODE_LOCK_SHIFT              2u
#define BZ_LOOP_STATUS_CODE_LOCK_MASK               0x00000004u
#define BZ_LOOP_STATUS_CN0_SHIFT                    16u
#define BZ_LOOP_STATUS_CN0_MASK                     0xFFFF0000u
#define BZ_LOOP_CODE_RATE_HI_SHIFT                  0u
#define BZ_LOOP_CODE_RATE_HI_MASK                   0x000000FFu

/* Acquisition engine. The ACQ_ prefix keeps its names apart from the
   channel registers and the code RAM window. */
#define BZ_ACQ_COMMAND_OFFSET                       0x500u
#define BZ_ACQ_STATUS_OFFSET                        0x504u
#define BZ_ACQ_CAPTURE_CTRL_OFFSET                  0x508u
#define BZ_ACQ_CAPTURE_INDEX_LO_OFFSET              0x50Cu
#define BZ_ACQ_CAPTURE_INDEX_HI_OFFSET              0x510u
#define BZ_ACQ_MIX_RATE_OFFSET                      0x514u
#define BZ_ACQ_DEC_RATE_OFFSET                      0x518u
#define BZ_ACQ_BIN_CENTER_OFFSET                    0x51Cu
#define BZ_ACQ_BIN_STEP_OFFSET                      0x520u
#define BZ_ACQ_SEARCH_CTRL_OFFSET                   0x524u
#define BZ_ACQ_EXCLUSION_OFFSET                     0x528u
#define BZ_ACQ_THRESHOLD_OFFSET                     0x52Cu
#define BZ_ACQ_CODE_CTRL_OFFSET                     0x530u
#define BZ_ACQ_CODE_RAM_BASE_OFFSET                 0x534u
#define BZ_ACQ_CODE_LFSR_TAPS_OFFSET                0x538u
#define BZ_ACQ_CODE_LFSR_INIT_OFFSET                0x53Cu
#define BZ_ACQ_CODE_LFSR_STAGES_OFFSET              0x540u
#define BZ_ACQ_CODE_SUBCARRIER_OFFSET               0x544u
#define BZ_ACQ_CODE_RATE_LO_OFFSET                  0x548u
#define BZ_ACQ_CODE_RATE_HI_OFFSET                  0x54Cu
#define BZ_ACQ_CODE_TAG_OFFSET                      0x550u
#define BZ_ACQ_CACHE_CTRL_OFFSET                    0x554u
#define BZ_ACQ_CACHE_STATUS_OFFSET                  0x558u
#define BZ_ACQ_CACHE_TAGS_OFFSET                    0x55Cu
#define BZ_ACQ_HO_CTRL_OFFSET                       0x560u
#define BZ_ACQ_HO_CARRIER_IF_OFFSET                 0x564u
#define BZ_ACQ_HO_CODE_RATE_LO_OFFSET               0x568u
#define BZ_ACQ_HO_CODE_RATE_HI_OFFSET               0x56Cu
#define BZ_ACQ_HO_AID_RATIO_OFFSET                  0x570u
#define BZ_ACQ_START_INDEX_LO_OFFSET                0x580u
#define BZ_ACQ_START_INDEX_HI_OFFSET                0x584u
#define BZ_ACQ_GRID_MEAN_OFFSET                     0x588u
#define BZ_ACQ_SEARCH_CYCLES_OFFSET                 0x58Cu
#define BZ_ACQ_PEAK_VALUE_OFFSET(k)                 (0x590u + 8u * (unsigned)(k))
#define BZ_ACQ_PEAK_POS_OFFSET(k)                   (0x594u + 8u * (unsigned)(k))
#define BZ_ACQ_SENT_TARGET_OFFSET                   0x5B0u
#define BZ_ACQ_SENT_CARRIER_OFFSET                  0x5B4u
#define BZ_ACQ_SENT_CODE_RATE_LO_OFFSET             0x5B8u
#define BZ_ACQ_SENT_CODE_RATE_HI_OFFSET             0x5BCu
#define BZ_ACQ_SENT_CODE_CHIP_OFFSET                0x5C0u
#define BZ_ACQ_SENT_CODE_FRACTION_OFFSET            0x5C4u
#define BZ_ACQ_GRID_SUM_LO_OFFSET                   0x5C8u
#define BZ_ACQ_GRID_SUM_HI_OFFSET                   0x5CCu
#define BZ_ACQ_NUM_PEAKS                            4u

#define BZ_ACQ_COMMAND_START_SHIFT                  0u
#define BZ_ACQ_COMMAND_START_MASK                   0x00000001u
#define BZ_ACQ_COMMAND_ABORT_SHIFT                  1u
#define BZ_ACQ_COMMAND_ABORT_MASK                   0x00000002u

#define BZ_ACQ_STATUS_BUSY_SHIFT                    0u
#define BZ_ACQ_STATUS_BUSY_MASK                     0x00000001u
#define BZ_ACQ_STATUS_PHASE_SHIFT                   1u
#define BZ_ACQ_STATUS_PHASE_MASK                    0x0000000Eu
#define BZ_ACQ_STATUS_RESULT_SHIFT                  4u
#define BZ_ACQ_STATUS_RESULT_MASK                   0x000000F0u
#define BZ_ACQ_STATUS_CACHE_HIT_SHIFT               8u
#define BZ_ACQ_STATUS_CACHE_HIT_MASK                0x00000100u
#define BZ_ACQ_STATUS_CACHE_ENTRY_SHIFT             9u
#define BZ_ACQ_STATUS_CACHE_ENTRY_MASK              0x00000200u

#define BZ_ACQ_PHASE_IDLE                           0u
#define BZ_ACQ_PHASE_WAIT                           1u
#define BZ_ACQ_PHASE_CAPTURE                        2u
#define BZ_ACQ_PHASE_CODE                           3u
#define BZ_ACQ_PHASE_SEARCH                         4u
#define BZ_ACQ_PHASE_RESULT                         5u
#define BZ_ACQ_PHASE_HANDOFF                        6u

#define BZ_ACQ_RESULT_NONE                          0u
#define BZ_ACQ_RESULT_PASS                          1u
#define BZ_ACQ_RESULT_FAIL                          2u
#define BZ_ACQ_RESULT_GAP                           3u
#define BZ_ACQ_RESULT_ABORTED                       4u
#define BZ_ACQ_RESULT_HO_APPLIED                    5u
#define BZ_ACQ_RESULT_HO_LATE                       6u
#define BZ_ACQ_RESULT_HO_BUSY                       7u
#define BZ_ACQ_RESULT_BAD_CONFIG                    8u
#define BZ_ACQ_RESULT_HO_LOST                       9u
#define BZ_ACQ_RESULT_HO_ABORTED                    10u

#define BZ_ACQ_CAPTURE_CTRL_AT_INDEX_SHIFT          0u
#define BZ_ACQ_CAPTURE_CTRL_AT_INDEX_MASK           0x00000001u
#define BZ_ACQ_CAPTURE_CTRL_REQ_SHIFT_SHIFT         4u
#define BZ_ACQ_CAPTURE_CTRL_REQ_SHIFT_MASK          0x000000F0u

#define BZ_ACQ_SEARCH_CTRL_BIN_COUNT_SHIFT          0u
#define BZ_ACQ_SEARCH_CTRL_BIN_COUNT_MASK           0x0000003Fu
#define BZ_ACQ_SEARCH_CTRL_PROD_SHIFT_SHIFT         8u
#define BZ_ACQ_SEARCH_CTRL_PROD_SHIFT_MASK          0x00001F00u
#define BZ_ACQ_SEARCH_CTRL_POWER_SHIFT_SHIFT        16u
#define BZ_ACQ_SEARCH_CTRL_POWER_SHIFT_MASK         0x000F0000u
#define BZ_ACQ_BIN_COUNT_MAX                        41u
#define BZ_ACQ_EXCLUSION_CODE_SHIFT                 0u
#define BZ_ACQ_EXCLUSION_CODE_MASK                  0x00003FFFu
#define BZ_ACQ_EXCLUSION_BINS_SHIFT                 16u
#define BZ_ACQ_EXCLUSION_BINS_MASK                  0x003F0000u
#define BZ_ACQ_THRESHOLD_PEAK_RATIO_SHIFT           0u
#define BZ_ACQ_THRESHOLD_PEAK_RATIO_MASK            0x0000FFFFu
#define BZ_ACQ_THRESHOLD_MEAN_RATIO_SHIFT           16u
#define BZ_ACQ_THRESHOLD_MEAN_RATIO_MASK            0xFFFF0000u

#define BZ_ACQ_CODE_CTRL_CODE_LENGTH_SHIFT          0u
#define BZ_ACQ_CODE_CTRL_CODE_LENGTH_MASK           0x00003FFFu
#define BZ_ACQ_CODE_CTRL_SOURCE_RAM_SHIFT           16u
#define BZ_ACQ_CODE_CTRL_SOURCE_RAM_MASK            0x00010000u
#define BZ_ACQ_CODE_CTRL_CHANNEL_SHIFT              24u
#define BZ_ACQ_CODE_CTRL_CHANNEL_MASK               0x3F000000u
#define BZ_ACQ_CODE_RAM_BASE_SHIFT                  0u
#define BZ_ACQ_CODE_RAM_BASE_MASK                   0x00001FFFu
#define BZ_ACQ_CODE_LFSR_A_SHIFT                    0u
#define BZ_ACQ_CODE_LFSR_A_MASK                     0x0000FFFFu
#define BZ_ACQ_CODE_LFSR_B_SHIFT                    16u
#define BZ_ACQ_CODE_LFSR_B_MASK                     0xFFFF0000u
#define BZ_ACQ_CODE_LFSR_STAGES_A_SHIFT             0u
#define BZ_ACQ_CODE_LFSR_STAGES_A_MASK              0x0000000Fu
#define BZ_ACQ_CODE_LFSR_STAGES_B_SHIFT             4u
#define BZ_ACQ_CODE_LFSR_STAGES_B_MASK              0x000000F0u
#define BZ_ACQ_CODE_RATE_HI_SHIFT                   0u
#define BZ_ACQ_CODE_RATE_HI_MASK                    0x000000FFu
#define BZ_ACQ_CODE_TAG_SHIFT                       0u
#define BZ_ACQ_CODE_TAG_MASK                        0x0000FFFFu

#define BZ_ACQ_CACHE_CTRL_CLEAR_0_SHIFT             0u
#define BZ_ACQ_CACHE_CTRL_CLEAR_0_MASK              0x00000001u
#define BZ_ACQ_CACHE_CTRL_CLEAR_1_SHIFT             1u
#define BZ_ACQ_CACHE_CTRL_CLEAR_1_MASK              0x00000002u
#define BZ_ACQ_CACHE_STATUS_VALID_0_SHIFT           0u
#define BZ_ACQ_CACHE_STATUS_VALID_0_MASK            0x00000001u
#define BZ_ACQ_CACHE_STATUS_VALID_1_SHIFT           1u
#define BZ_ACQ_CACHE_STATUS_VALID_1_MASK            0x00000002u
#define BZ_ACQ_CACHE_TAGS_TAG_0_SHIFT               0u
#define BZ_ACQ_CACHE_TAGS_TAG_0_MASK                0x0000FFFFu
#define BZ_ACQ_CACHE_TAGS_TAG_1_SHIFT               16u
#define BZ_ACQ_CACHE_TAGS_TAG_1_MASK                0xFFFF0000u

#define BZ_ACQ_HO_CTRL_ENABLE_SHIFT                 0u
#define BZ_ACQ_HO_CTRL_ENABLE_MASK                  0x00000001u
#define BZ_ACQ_HO_CTRL_CHANNEL_SHIFT                8u
#define BZ_ACQ_HO_CTRL_CHANNEL_MASK                 0x00003F00u
#define BZ_ACQ_HO_CTRL_LEAD_SHIFT                   16u
#define BZ_ACQ_HO_CTRL_LEAD_MASK                    0x00FF0000u
#define BZ_ACQ_HO_LEAD_MIN                          4u
#define BZ_ACQ_HO_CODE_RATE_HI_SHIFT                0u
#define BZ_ACQ_HO_CODE_RATE_HI_MASK                 0x000000FFu
#define BZ_ACQ_HO_AID_RATIO_SHIFT                   0u
#define BZ_ACQ_HO_AID_RATIO_MASK                    0x0003FFFFu

#define BZ_ACQ_PEAK_POS_TAU_SHIFT                   0u
#define BZ_ACQ_PEAK_POS_TAU_MASK                    0x00003FFFu
#define BZ_ACQ_PEAK_POS_BIN_SHIFT                   16u
#define BZ_ACQ_PEAK_POS_BIN_MASK                    0x003F0000u
#define BZ_ACQ_PEAK_POS_VALID_SHIFT                 31u
#define BZ_ACQ_PEAK_POS_VALID_MASK                  0x80000000u
#define BZ_ACQ_SENT_CODE_RATE_HI_SHIFT              0u
#define BZ_ACQ_SENT_CODE_RATE_HI_MASK               0x000000FFu
#define BZ_ACQ_SENT_CODE_CHIP_SHIFT                 0u
#define BZ_ACQ_SENT_CODE_CHIP_MASK                  0x00003FFFu

/* Measurement latch */
#define BZ_MEAS_RECORDS_OFFSET                      0x600u
#define BZ_MEAS_LOST_OFFSET                         0x604u

/* Synchronizer, global registers */
#define BZ_SYNCED_LO_OFFSET                         0x800u
#define BZ_SYNCED_HI_OFFSET                         0x804u
#define BZ_SYNCED_HI_MASK                           0x0000FFFFu
#define BZ_SYNC_ERROR_OFFSET                        0x808u
#define BZ_SYNC_ERROR_LATE_SHIFT                    0u
#define BZ_SYNC_ERROR_LATE_MASK                     0x00000001u

/* Synchronizer channel registers, one block per channel. The front end's
   SYNC_CTRL keeps its name, so these carry SYNC_CHAN. */
#define BZ_SYNC_CHAN_BASE                           0x09000u
#define BZ_SYNC_CHAN_STRIDE                         0x20u
#define BZ_SYNC_CHAN_SIZE                           (BZ_SYNC_CHAN_STRIDE * BZ_NUM_CHANNELS)
#define BZ_SYNC_CHAN_OFFSET(c, reg)                 (BZ_SYNC_CHAN_BASE + BZ_SYNC_CHAN_STRIDE * (unsigned)(c) + (reg))

#define BZ_SYNC_CHAN_CTRL                           0x00u
#define BZ_SYNC_CHAN_ALIGN                          0x04u
#define BZ_SYNC_CHAN_BIT_SYNC                       0x08u
#define BZ_SYNC_CHAN_STATUS                         0x0Cu
#define BZ_SYNC_CHAN_SYMBOLS                        0x10u

#define BZ_SYNC_CHAN_CTRL_MODE_SHIFT                0u
#define BZ_SYNC_CHAN_CTRL_MODE_MASK                 0x00000003u
#define BZ_SYNC_CHAN_CTRL_SYMBOLS_SHIFT             2u
#define BZ_SYNC_CHAN_CTRL_SYMBOLS_MASK              0x00000004u
#define BZ_SYNC_CHAN_CTRL_ROTATION_SHIFT            4u
#define BZ_SYNC_CHAN_CTRL_ROTATION_MASK             0x00000030u
#define BZ_SYNC_CHAN_CTRL_TOLERANCE_SHIFT           8u
#define BZ_SYNC_CHAN_CTRL_TOLERANCE_MASK            0x00007F00u
#define BZ_SYNC_CHAN_CTRL_CONFIRM_SHIFT             16u
#define BZ_SYNC_CHAN_CTRL_CONFIRM_MASK              0x000F0000u
#define BZ_SYNC_CHAN_CTRL_LOSS_SHIFT                24u
#define BZ_SYNC_CHAN_CTRL_LOSS_MASK                 0x0F000000u

#define BZ_SYNC_MODE_OFF                            0u
#define BZ_SYNC_MODE_PILOT                          1u
#define BZ_SYNC_MODE_BIT                            2u

#define BZ_SYNC_CHAN_ALIGN_DATA_INDEX_SHIFT         0u
#define BZ_SYNC_CHAN_ALIGN_DATA_INDEX_MASK          0x0000007Fu
#define BZ_SYNC_CHAN_ALIGN_SYMBOL_PERIODS_SHIFT     8u
#define BZ_SYNC_CHAN_ALIGN_SYMBOL_PERIODS_MASK      0x00001F00u
#define BZ_SYNC_SYMBOL_PERIODS_MIN                  1u
#define BZ_SYNC_SYMBOL_PERIODS_MAX                  20u

#define BZ_SYNC_CHAN_BIT_SYNC_PERIODS_SHIFT         0u
#define BZ_SYNC_CHAN_BIT_SYNC_PERIODS_MASK          0x0000001Fu
#define BZ_SYNC_CHAN_BIT_SYNC_COUNT_SHIFT           8u
#define BZ_SYNC_CHAN_BIT_SYNC_COUNT_MASK            0x0000FF00u
#define BZ_SYNC_CHAN_BIT_SYNC_FACTOR_SHIFT          16u
#define BZ_SYNC_CHAN_BIT_SYNC_FACTOR_MASK           0x00FF0000u
#define BZ_SYNC_BIT_PERIODS_MIN                     2u
#define BZ_SYNC_BIT_PERIODS_MAX                     20u

#define BZ_SYNC_CHAN_STATUS_STATE_SHIFT             0u
#define BZ_SYNC_CHAN_STATUS_STATE_MASK              0x00000007u
#define BZ_SYNC_CHAN_STATUS_LOST_SHIFT              3u
#define BZ_SYNC_CHAN_STATUS_LOST_MASK               0x00000008u
#define BZ_SYNC_CHAN_STATUS_POLARITY_SHIFT          4u
#define BZ_SYNC_CHAN_STATUS_POLARITY_MASK           0x00000010u
#define BZ_SYNC_CHAN_STATUS_BIT_OFFSET_SHIFT        8u
#define BZ_SYNC_CHAN_STATUS_BIT_OFFSET_MASK         0x00001F00u
#define BZ_SYNC_CHAN_STATUS_SCORE_SHIFT             16u
#define BZ_SYNC_CHAN_STATUS_SCORE_MASK              0x00FF0000u

#define BZ_SYNC_STATE_IDLE                          0u
#define BZ_SYNC_STATE_SEARCH                        1u
#define BZ_SYNC_STATE_CONFIRM                       2u
#define BZ_SYNC_STATE_ALIGN                         3u
#define BZ_SYNC_STATE_PENDING                       4u
#define BZ_SYNC_STATE_SYNCED                        5u
#define BZ_SYNC_STATE_LOSING                        6u

/* Record DMA, ring 0 dump records, ring 1 measurement records, ring 2 symbols */
#define BZ_DUMP_CHAN_EN_LO_OFFSET                   0x700u
#define BZ_DUMP_CHAN_EN_HI_OFFSET                   0x704u
#define BZ_DUMP_CHAN_EN_HI_MASK                     0x0000FFFFu

#define BZ_RING_DUMP                                0u
#define BZ_RING_MEAS                                1u
#define BZ_RING_SYMBOL                              2u
#define BZ_NUM_RINGS                                3u
#define BZ_RING_STRIDE                              0x20u
#define BZ_RING_BASE_LO_OFFSET(k)                   (0x720u + BZ_RING_STRIDE * (unsigned)(k))
#define BZ_RING_BASE_HI_OFFSET(k)                   (0x724u + BZ_RING_STRIDE * (unsigned)(k))
#define BZ_RING_SIZE_OFFSET(k)                      (0x728u + BZ_RING_STRIDE * (unsigned)(k))
#define BZ_RING_CTRL_OFFSET(k)                      (0x72Cu + BZ_RING_STRIDE * (unsigned)(k))
#define BZ_RING_WR_PTR_OFFSET(k)                    (0x730u + BZ_RING_STRIDE * (unsigned)(k))
#define BZ_RING_RD_PTR_OFFSET(k)                    (0x734u + BZ_RING_STRIDE * (unsigned)(k))
#define BZ_RING_STATUS_OFFSET(k)                    (0x738u + BZ_RING_STRIDE * (unsigned)(k))
#define BZ_RING_DROPS_OFFSET(k)                     (0x73Cu + BZ_RING_STRIDE * (unsigned)(k))

#define BZ_RING_BASE_LO_MASK                        0xFFFFFFF0u
#define BZ_RING_SIZE_SHIFT                          0u
#define BZ_RING_SIZE_MASK                           0x0000FFFFu
#define BZ_RING_SIZE_RESET                          2u
#define BZ_RING_SIZE_MIN                            2u
#define BZ_RING_CTRL_ENABLE_SHIFT                   0u
#define BZ_RING_CTRL_ENABLE_MASK                    0x00000001u
#define BZ_RING_PTR_SHIFT                           0u
#define BZ_RING_PTR_MASK                            0x0000FFFFu
#define BZ_RING_STATUS_ERROR_SHIFT                  0u
#define BZ_RING_STATUS_ERROR_MASK                   0x00000001u
#define BZ_RING_STATUS_FULL_SHIFT                   1u
#define BZ_RING_STATUS_FULL_MASK                    0x00000002u
#define BZ_RING_STATUS_DRAINED_SHIFT                2u
#define BZ_RING_STATUS_DRAINED_MASK                 0x00000004u
#define BZ_RING_STATUS_RESET                        0x00000004u

/* Records in memory, 16-byte beats */
#define BZ_RECORD_BEAT_BYTES                        16u
#define BZ_MEAS_RECORD_BYTES                        1568u
#define BZ_DUMP_RECORD_BYTES                        96u
#define BZ_SYMBOL_RECORD_BYTES                      32u
#define BZ_MEAS_HEADER_CHANNELS_SHIFT               32u
#define BZ_MEAS_HEADER_SYNC_SHIFT                   40u
#define BZ_MEAS_HEADER_COASTED_SHIFT                41u
#define BZ_MEAS_HEADER_TIME_LOST_SHIFT              42u
#define BZ_MEAS_CHAN_VALID_SHIFT                    120u
#define BZ_MEAS_CHAN_PHASE_LOCK_SHIFT               121u
#define BZ_MEAS_CHAN_FREQ_LOCK_SHIFT                122u
#define BZ_MEAS_CHAN_CODE_LOCK_SHIFT                123u
#define BZ_MEAS_CHAN_GENERATION_SHIFT               124u
/* Symbol record beat 1: I [31:0], Q [63:32] */
#define BZ_SYMBOL_CHANNEL_SHIFT                     64u
#define BZ_SYMBOL_GENERATION_SHIFT                  72u
#define BZ_SYMBOL_POLARITY_SHIFT                    76u
#define BZ_SYMBOL_COASTED_SHIFT                     77u
#define BZ_SYMBOL_COUNT_SHIFT                       80u

/* The block decodes the low 20 address bits */
#define BZ_ADDR_SPAN                                0x100000u

#endif /* BZ_GNSS_REGS_H */
