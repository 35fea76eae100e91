/* Torsk-L1T register map, as seen from the APB4 port */
#ifndef TSK_REGS_H
#define TSK_REGS_H

/* Identification */
#define TSK_ID_VALUE 0x54534B31u
#define TSK_VERSION_VALUE 0x00010003u
#define TSK_VERSION_MAJOR_SHIFT 16u
#define TSK_VERSION_MAJOR_MASK 0xFFFF0000u
#define TSK_VERSION_MINOR_SHIFT 0u
#define TSK_VERSION_MINOR_MASK 0x0000FFFFu

/* Control and status */
#define TSK_REG_ID 0x00000u
#define TSK_REG_VERSION 0x00004u
#define TSK_REG_CTRL 0x00008u
#define TSK_REG_STATUS 0x0000Cu
#define TSK_REG_ERR 0x00010u
#define TSK_REG_IRQ_EN 0x00014u
#define TSK_REG_ORBIT_LEN 0x00018u
#define TSK_REG_RECOVER_COUNT 0x0001Cu
#define TSK_REG_CROSSING 0x00020u
#define TSK_REG_ORBIT 0x00024u
#define TSK_REG_LANE_STICKY0 0x00028u
#define TSK_REG_LANE_STICKY1 0x0002Cu
#define TSK_REG_ORBIT_LEN_ACTIVE 0x00030u

#define TSK_CTRL_COMMIT_SHIFT 0u
#define TSK_CTRL_COMMIT_MASK 0x00000001u
#define TSK_CTRL_RESYNC_SHIFT 1u
#define TSK_CTRL_RESYNC_MASK 0x00000002u

#define TSK_STATUS_SYNC_SHIFT 0u
#define TSK_STATUS_SYNC_MASK 0x00000001u
#define TSK_STATUS_COMMIT_SHIFT 1u
#define TSK_STATUS_COMMIT_MASK 0x00000002u
#define TSK_STATUS_BANK_SHIFT 2u
#define TSK_STATUS_BANK_MASK 0x00000004u
#define TSK_STATUS_RESYNC_SHIFT 3u
#define TSK_STATUS_RESYNC_MASK 0x00000008u
#define TSK_STATUS_HOLD_SHIFT 4u
#define TSK_STATUS_HOLD_MASK 0x00000010u
#define TSK_STATUS_SNAP_PENDING_SHIFT 5u
#define TSK_STATUS_SNAP_PENDING_MASK 0x00000020u
#define TSK_STATUS_SNAP_HELD_SHIFT 6u
#define TSK_STATUS_SNAP_HELD_MASK 0x00000040u
#define TSK_STATUS_SPY_CAPTURING_SHIFT 7u
#define TSK_STATUS_SPY_CAPTURING_MASK 0x00000080u
#define TSK_STATUS_SPY_PLAYING_SHIFT 8u
#define TSK_STATUS_SPY_PLAYING_MASK 0x00000100u
#define TSK_STATUS_HALO_SRC_SHIFT 16u
#define TSK_STATUS_HALO_SRC_MASK 0x00FF0000u

/* ERR and IRQ_EN share their bit positions */
#define TSK_ERR_BC0_SHIFT 0u
#define TSK_ERR_BC0_MASK 0x00000001u
#define TSK_ERR_LANE_SHIFT 1u
#define TSK_ERR_LANE_MASK 0x00000002u
#define TSK_ERR_SNAP_READY_SHIFT 2u
#define TSK_ERR_SNAP_READY_MASK 0x00000004u
#define TSK_ERR_SYNC_SHIFT 3u
#define TSK_ERR_SYNC_MASK 0x00000008u
#define TSK_ERR_APB_SHIFT 4u
#define TSK_ERR_APB_MASK 0x00000010u
#define TSK_ERR_SPY_DONE_SHIFT 5u
#define TSK_ERR_SPY_DONE_MASK 0x00000020u
#define TSK_ERR_ALL_MASK 0x0000003Fu

#define TSK_ORBIT_LEN_SHIFT 0u
#define TSK_ORBIT_LEN_MASK 0x00000FFFu
#define TSK_ORBIT_LEN_MIN 32u
#define TSK_ORBIT_LEN_MAX 4095u
#define TSK_ORBIT_LEN_RESET 3564u

#define TSK_RECOVER_COUNT_SHIFT 0u
#define TSK_RECOVER_COUNT_MASK 0x00000FFFu
#define TSK_RECOVER_COUNT_MIN 1u
#define TSK_RECOVER_COUNT_MAX 4095u
#define TSK_RECOVER_COUNT_RESET 16u

#define TSK_CROSSING_XING_SHIFT 0u
#define TSK_CROSSING_XING_MASK 0x00000FFFu
#define TSK_CROSSING_PHASE_SHIFT 16u
#define TSK_CROSSING_PHASE_MASK 0x000F0000u
#define TSK_CROSSING_PHASE_UNSYNCED 15u

#define TSK_LANE_STICKY1_MASK 0x0000000Fu

/* Halo exchange. Bit d of halo_src_i and of STATUS.HALO_SRC is direction d, and the streams
   of each direction follow each other on xchg_*_o and xchg_*_i in the same order. In-stream k
   of a side direction feeds the k-th lane of its halo column or row; out-stream k carries the
   k-th lane of the column or row next to it. An in-stream header of crossing N must arrive
   in T_N + 2 to T_N + 10 at the ports, two cycles after a link's window. A corner lane takes
   its diagonal stream, else its phi side, else its eta side, else its link. */
#define TSK_HALO_PHI_LO 0u
#define TSK_HALO_PHI_HI 1u
#define TSK_HALO_ETA_LO 2u
#define TSK_HALO_ETA_HI 3u
#define TSK_HALO_ETA_LO_PHI_LO 4u
#define TSK_HALO_ETA_LO_PHI_HI 5u
#define TSK_HALO_ETA_HI_PHI_LO 6u
#define TSK_HALO_ETA_HI_PHI_HI 7u
#define TSK_HALO_DIRS 8u
#define TSK_XCHG_STREAMS 28u
#define TSK_XCHG_SIDE_STREAMS 6u
#define TSK_XCHG_DELAY 2u
#define TSK_XCHG_STREAM_BASE(dir) \
  ((unsigned)(dir) < 4u ? 6u * (unsigned)(dir) : 20u + (unsigned)(dir))
#define TSK_HALO_OPPOSITE(dir) ((unsigned)(dir) < 4u ? (unsigned)(dir) ^ 1u : 11u - (unsigned)(dir))

/* Banked physics parameters, written to the shadow bank */
#define TSK_REG_WINDOW 0x00100u
#define TSK_REG_SEED_THR 0x00104u
#define TSK_REG_PU_EN 0x00108u
#define TSK_REG_T0 0x0010Cu
#define TSK_REG_E_MIN 0x00110u
#define TSK_REG_T_MAX 0x00114u
#define TSK_REG_FRAC_MIN 0x00118u
#define TSK_REG_HIST_SHIFT 0x0011Cu
#define TSK_REG_VTX_TIME_EN 0x00120u
#define TSK_REG_VTX_T_OFFSET 0x00124u
#define TSK_REG_OOT_EN 0x00128u
#define TSK_REG_OOT_THR 0x0012Cu
#define TSK_REG_OOT_FRAC 0x00130u
#define TSK_NUM_Z_EDGES 15u
#define TSK_REG_Z_EDGE0 0x00140u
#define TSK_REG_Z_EDGE(i) (TSK_REG_Z_EDGE0 + 4u * (unsigned)(i))
#define TSK_NUM_ET_EDGES 15u
#define TSK_REG_ET_EDGE0 0x00180u
#define TSK_REG_ET_EDGE(i) (TSK_REG_ET_EDGE0 + 4u * (unsigned)(i))

#define TSK_WINDOW_MASK 0x00000003u
#define TSK_WINDOW_3 0u
#define TSK_WINDOW_5 1u
#define TSK_WINDOW_7 2u
#define TSK_WINDOW_9 3u
#define TSK_SEED_THR_MASK 0x000003FFu
#define TSK_PU_EN_MASK 0x00000001u
#define TSK_T0_MASK 0x0000FFFFu
#define TSK_E_MIN_MASK 0x00000FFFu
#define TSK_T_MAX_MASK 0x00001FFFu
#define TSK_T_MAX_RESET 4096u
#define TSK_FRAC_MIN_MASK 0x000001FFu
#define TSK_FRAC_MIN_MAX 256u
#define TSK_HIST_SHIFT_MASK 0x00000007u
#define TSK_VTX_TIME_EN_MASK 0x00000001u
#define TSK_VTX_T_OFFSET_MASK 0x0000FFFFu
#define TSK_OOT_EN_MASK 0x00000001u
#define TSK_OOT_THR_MASK 0x0001FFFFu
#define TSK_OOT_FRAC_MASK 0x000003FFu
#define TSK_Z_EDGE_MASK 0x00000FFFu
#define TSK_ET_EDGE_MASK 0x0001FFFFu

/* LUT windows, one word per entry */
#define TSK_LUT_OFFSET_BASE 0x10000u
#define TSK_LUT_OFFSET_ENTRIES 4608u
#define TSK_LUT_OFFSET_MASK 0x0000FFFFu
#define TSK_LUT_WALK_BASE 0x18000u
#define TSK_LUT_WALK_ENTRIES 1024u
#define TSK_LUT_WALK_MASK 0x00001FFFu
#define TSK_LUT_PATH_BASE 0x1C000u
#define TSK_LUT_PATH_ENTRIES 3072u
#define TSK_LUT_PATH_MASK 0x00001FFFu
#define TSK_LUT_WEIGHT_BASE 0x20000u
#define TSK_LUT_WEIGHT_ENTRIES 4096u
#define TSK_LUT_WEIGHT_MASK 0x0000FFFFu
#define TSK_LUT_THR_DELAYED_BASE 0x24000u
#define TSK_LUT_THR_DELAYED_ENTRIES 384u
#define TSK_LUT_THR_DELAYED_MASK 0x0003FFFFu
#define TSK_LUT_THR_EARLY_BASE 0x24800u
#define TSK_LUT_THR_EARLY_ENTRIES 384u
#define TSK_LUT_THR_EARLY_MASK 0x0003FFFFu

#define TSK_LUT_ENTRY(base, index) ((base) + 4u * (unsigned)(index))
#define TSK_CHANNEL(lane, tower, depth) \
  (128u * (unsigned)(lane) + 8u * (unsigned)(tower) + (unsigned)(depth))
#define TSK_WALK_INDEX(energy) (((unsigned)(energy) >> 2) & 0x3FFu)
#define TSK_PATH_INDEX(ring, depth, zbin) \
  (128u * (unsigned)(ring) + 16u * (unsigned)(depth) + (unsigned)(zbin))
#define TSK_THR_INDEX(ring, et_bin) (16u * (unsigned)(ring) + (unsigned)(et_bin))

/* Monitor */
#define TSK_REG_MON_CTRL 0x30000u
#define TSK_MON_CTRL_SNAP_REQ_SHIFT 0u
#define TSK_MON_CTRL_SNAP_REQ_MASK 0x00000001u
#define TSK_MON_CTRL_SNAP_REL_SHIFT 1u
#define TSK_MON_CTRL_SNAP_REL_MASK 0x00000002u
#define TSK_REG_SNAP_ORBIT 0x30004u
#define TSK_REG_SNAP_SKIPPED 0x30008u
#define TSK_REG_SNAP_CROSSINGS 0x3000Cu
#define TSK_REG_SNAP_PROMPT 0x30010u
#define TSK_REG_SNAP_DELAYED 0x30014u
#define TSK_REG_SNAP_EARLY 0x30018u
#define TSK_REG_SNAP_ERRXING 0x3001Cu
#define TSK_REG_SNAP_VTXTIME 0x30020u
#define TSK_REG_SNAP_VETOED 0x30024u
#define TSK_REG_SNAP_LANEERR(lane, kind) \
  (0x30100u + 4u * (8u * (unsigned)(lane) + (unsigned)(kind)))
#define TSK_SNAP_LANEERR_MASK 0x0000FFFFu
#define TSK_NUM_ERR_KINDS 6u
#define TSK_ERR_KIND_CRC 0u
#define TSK_ERR_KIND_COUNT 1u
#define TSK_ERR_KIND_LENGTH 2u
#define TSK_ERR_KIND_CROSSING 3u
#define TSK_ERR_KIND_WINDOW 4u
#define TSK_ERR_KIND_MISSING 5u

#define TSK_HIST_BASE 0x40000u
#define TSK_HIST_RINGS 24u
#define TSK_HIST_BINS 64u
#define TSK_HIST_ENTRIES 1536u
#define TSK_REG_HIST(ring, bin) (TSK_HIST_BASE + 4u * (64u * (unsigned)(ring) + (unsigned)(bin)))
#define TSK_HIST_MASK 0x00FFFFFFu

/* Spy and playback */
#define TSK_REG_SPY_CTRL 0x50000u
#define TSK_SPY_CTRL_ARM_SHIFT 0u
#define TSK_SPY_CTRL_ARM_MASK 0x00000001u
#define TSK_SPY_CTRL_PLAY_SHIFT 1u
#define TSK_SPY_CTRL_PLAY_MASK 0x00000002u
#define TSK_REG_SPY_STICKY0 0x50004u
#define TSK_REG_SPY_STICKY1 0x50008u
#define TSK_SPY_STICKY1_MASK 0x0000000Fu

#define TSK_SPY_BASE 0x80000u
#define TSK_SPY_LANE_STRIDE 512u
#define TSK_SPY_WORDS(spy_depth) (11u * (unsigned)(spy_depth) + 8u)
#define TSK_SPY_DATA(lane, word) \
  (TSK_SPY_BASE + 8u * (TSK_SPY_LANE_STRIDE * (unsigned)(lane) + (unsigned)(word)))
#define TSK_SPY_FLAGS(lane, word) (TSK_SPY_DATA(lane, word) + 4u)
#define TSK_SPY_FLAGS_VALID_MASK 0x00000001u
#define TSK_SPY_FLAGS_SOF_MASK 0x00000002u

#define TSK_SPY_VTX_BASE 0xB0000u
#define TSK_SPY_VTX(crossing) (TSK_SPY_VTX_BASE + 4u * (unsigned)(crossing))
#define TSK_SPY_VTX_Z_SHIFT 0u
#define TSK_SPY_VTX_Z_MASK 0x00000FFFu
#define TSK_SPY_VTX_TAKEN_SHIFT 12u
#define TSK_SPY_VTX_TAKEN_MASK 0x00001000u
#define TSK_SPY_VTX_TIME_SHIFT 13u
#define TSK_SPY_VTX_TIME_MASK 0x01FFE000u
#define TSK_SPY_VTX_TIME_VALID_SHIFT 25u
#define TSK_SPY_VTX_TIME_VALID_MASK 0x02000000u

#endif
