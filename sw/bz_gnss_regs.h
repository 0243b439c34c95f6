/* Batz-GNSS register map, offsets relative to the block's APB base */
#ifndef BZ_GNSS_REGS_H
#define BZ_GNSS_REGS_H

/* Global */
#define BZ_ID_OFFSET                         0x000u
#define BZ_VERSION_OFFSET                    0x004u
#define BZ_CONFIG_OFFSET                     0x008u
#define BZ_IRQ_STATUS_OFFSET                 0x010u
#define BZ_IRQ_ENABLE_OFFSET                 0x014u
#define BZ_STATUS_OFFSET                     0x020u

#define BZ_ID_VALUE                          0x425A4753u
#define BZ_VERSION_VALUE                     0x00000100u

#define BZ_CONFIG_SLICES_SHIFT               0u
#define BZ_CONFIG_SLICES_MASK                0x0000000Fu
#define BZ_CONFIG_CHANNELS_PER_SLICE_SHIFT   4u
#define BZ_CONFIG_CHANNELS_PER_SLICE_MASK    0x00000FF0u
#define BZ_CONFIG_RING_BLOCKS_SHIFT          12u
#define BZ_CONFIG_RING_BLOCKS_MASK           0x000FF000u
#define BZ_CONFIG_SAMPLE_FIFO_DEPTH_SHIFT    20u
#define BZ_CONFIG_SAMPLE_FIFO_DEPTH_MASK     0x0FF00000u

/* IRQ_STATUS bits, IRQ_ENABLE uses the same positions */
#define BZ_IRQ_STATUS_OVERFLOW_SHIFT         0u
#define BZ_IRQ_STATUS_OVERFLOW_MASK          0x00000001u
#define BZ_IRQ_STATUS_TIME_LOST_SHIFT        1u
#define BZ_IRQ_STATUS_TIME_LOST_MASK         0x00000002u
#define BZ_IRQ_STATUS_AGC_DONE_SHIFT         2u
#define BZ_IRQ_STATUS_AGC_DONE_MASK          0x00000004u
#define BZ_IRQ_STATUS_SYNC_DONE_SHIFT        3u
#define BZ_IRQ_STATUS_SYNC_DONE_MASK         0x00000008u
#define BZ_IRQ_STATUS_SYNC_UNARMED_SHIFT     4u
#define BZ_IRQ_STATUS_SYNC_UNARMED_MASK      0x00000010u
#define BZ_IRQ_STATUS_EPOCH_LOST_SHIFT       5u
#define BZ_IRQ_STATUS_EPOCH_LOST_MASK        0x00000020u
#define BZ_IRQ_STATUS_SAMPLE_RESET_SHIFT     6u
#define BZ_IRQ_STATUS_SAMPLE_RESET_MASK      0x00000040u
#define BZ_IRQ_STATUS_BLOCK_LOST_SHIFT       7u
#define BZ_IRQ_STATUS_BLOCK_LOST_MASK        0x00000080u
#define BZ_IRQ_STATUS_ALL_MASK               0x000000FFu

#define BZ_STATUS_FIFO_OPEN_SHIFT            0u
#define BZ_STATUS_FIFO_OPEN_MASK             0x00000001u
#define BZ_STATUS_TIME_LOST_SHIFT            1u
#define BZ_STATUS_TIME_LOST_MASK             0x00000002u
#define BZ_STATUS_SYNC_ARMED_SHIFT           2u
#define BZ_STATUS_SYNC_ARMED_MASK            0x00000004u
#define BZ_STATUS_SYNC_SEND_PENDING_SHIFT    3u
#define BZ_STATUS_SYNC_SEND_PENDING_MASK     0x00000008u
#define BZ_STATUS_TIMER_RUNNING_SHIFT        4u
#define BZ_STATUS_TIMER_RUNNING_MASK         0x00000010u

/* Sample input */
#define BZ_SI_CTRL_OFFSET                    0x100u
#define BZ_AGC_WINDOW_OFFSET                 0x104u
#define BZ_EPOCH_CTRL_OFFSET                 0x108u
#define BZ_EPOCH_PERIOD_OFFSET               0x10Cu
#define BZ_SYNC_CTRL_OFFSET                  0x110u
#define BZ_SYNC_VALUE_LO_OFFSET              0x114u
#define BZ_SYNC_VALUE_HI_OFFSET              0x118u
#define BZ_SAMPLE_COUNT_LO_OFFSET            0x120u
#define BZ_SAMPLE_COUNT_HI_OFFSET            0x124u
#define BZ_INDEX_OFFSET_LO_OFFSET            0x128u
#define BZ_INDEX_OFFSET_HI_OFFSET            0x12Cu
#define BZ_SYNC_INDEX_LO_OFFSET              0x130u
#define BZ_SYNC_INDEX_HI_OFFSET              0x134u
#define BZ_PREV_OFFSET_LO_OFFSET             0x138u
#define BZ_PREV_OFFSET_HI_OFFSET             0x13Cu
#define BZ_DROPPED_SAMPLES_OFFSET            0x140u
#define BZ_GAP_EVENTS_OFFSET                 0x144u
#define BZ_BLANKED_SAMPLES_OFFSET            0x148u
#define BZ_EPOCHS_OFFSET                     0x14Cu
#define BZ_HIST_I_OFFSET(k)                  (0x180u + 4u * (unsigned)(k))
#define BZ_HIST_Q_OFFSET(k)                  (0x1C0u + 4u * (unsigned)(k))
#define BZ_HIST_BINS                         9u

#define BZ_SI_CTRL_DC_EN_SHIFT               0u
#define BZ_SI_CTRL_DC_EN_MASK                0x00000001u
#define BZ_SI_CTRL_DC_SHIFT_SHIFT            4u
#define BZ_SI_CTRL_DC_SHIFT_MASK             0x000000F0u
#define BZ_SI_CTRL_BLANK_EN_SHIFT            8u
#define BZ_SI_CTRL_BLANK_EN_MASK             0x00000100u
#define BZ_SI_CTRL_BLANK_THRESHOLD_SHIFT     12u
#define BZ_SI_CTRL_BLANK_THRESHOLD_MASK      0x0000F000u
#define BZ_SI_CTRL_BLANK_PRE_SHIFT           16u
#define BZ_SI_CTRL_BLANK_PRE_MASK            0x00070000u
#define BZ_SI_CTRL_BLANK_HOLD_SHIFT          24u
#define BZ_SI_CTRL_BLANK_HOLD_MASK           0xFF000000u

#define BZ_AGC_WINDOW_SAMPLES_SHIFT          0u
#define BZ_AGC_WINDOW_SAMPLES_MASK           0x00FFFFFFu

#define BZ_EPOCH_CTRL_TIMER_EN_SHIFT         0u
#define BZ_EPOCH_CTRL_TIMER_EN_MASK          0x00000001u
#define BZ_EPOCH_CTRL_INTERNAL_SHIFT         1u
#define BZ_EPOCH_CTRL_INTERNAL_MASK          0x00000002u

#define BZ_EPOCH_PERIOD_RESET                75000u
#define BZ_EPOCH_PERIOD_MIN                  128u

#define BZ_SYNC_CTRL_ARM_SHIFT               0u
#define BZ_SYNC_CTRL_ARM_MASK                0x00000001u
#define BZ_SYNC_CTRL_DISARM_SHIFT            1u
#define BZ_SYNC_CTRL_DISARM_MASK             0x00000002u
#define BZ_SYNC_CTRL_SEND_SHIFT              2u
#define BZ_SYNC_CTRL_SEND_MASK               0x00000004u

/* Block buffer */
#define BZ_BB_STATUS_OFFSET                  0x200u
#define BZ_LOST_BLOCKS_OFFSET                0x204u

#define BZ_BB_STATUS_OCCUPANCY_SHIFT         0u
#define BZ_BB_STATUS_OCCUPANCY_MASK          0x0000000Fu

/* Ranges of units still to be built, they answer PSLVERR */
#define BZ_SCHED_BASE                        0x00300u
#define BZ_SCHED_SIZE                        0x00100u
#define BZ_LOOP_BASE                         0x00400u
#define BZ_LOOP_SIZE                         0x00100u
#define BZ_ACQ_BASE                          0x00500u
#define BZ_ACQ_SIZE                          0x00100u
#define BZ_MEAS_BASE                         0x00600u
#define BZ_MEAS_SIZE                         0x00100u
#define BZ_DMA_BASE                          0x00700u
#define BZ_DMA_SIZE                          0x00100u
#define BZ_CHAN_SHADOW_BASE                  0x01000u
#define BZ_CHAN_SHADOW_SIZE                  0x01000u
#define BZ_CHAN_SHADOW_STRIDE                64u
#define BZ_PATTERN_BASE                      0x02000u
#define BZ_PATTERN_SIZE                      0x02000u
#define BZ_CODE_RAM_BASE                     0x10000u
#define BZ_CODE_RAM_SIZE                     0x10000u

/* The block decodes the low 20 address bits */
#define BZ_ADDR_SPAN                         0x100000u

#endif /* BZ_GNSS_REGS_H */
