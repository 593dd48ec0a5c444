# ============================================================================
# __init__.py  Reference model of the beamformer
# ============================================================================

from .arithmetic import (
    aperture_products,
    coefficient_table,
    fine_root,
    isqrt_array,
    knot_grid,
    lagrange_basis,
    line_delays,
    line_offsets,
    radicand,
    transmit_root,
    transmit_root_recursion,
    weights,
    window_function,
    window_ratio,
    window_table,
)
from .block import (
    BUS_ERROR,
    COMBINED,
    DROPPED,
    MISSING_SAMPLE,
    NO_FIT,
    NO_PARTNER,
    TAG_ERROR,
    WINDOW_FAULT,
    BlockModel,
    LineRecord,
    Window,
)
from .build import BF64, BF128, READ_LAG, Build
from .checks import (
    DEADLINE_CYCLES,
    Check,
    RecordRead,
    Trigger,
    apply_triggers,
    armed_by_rule,
    check_schedule,
    check_time,
    latest_idle_last_beat,
    latest_last_beat,
    longest_check,
)
from .config import (
    BLOCK_ID,
    Bank,
    Ring,
    apply_bank_write,
    bank_from_registers,
    bank_register_writes,
    build_register,
    reset_bank,
)
from .double import bandlimited, delay_errors, double_lines, error_to_signal_db, exact_delays
from .fixed import (
    Beamformed,
    beamform,
    buffer_writes,
    delay_extremes,
    combine,
    corrected_samples,
    depth_table,
    equalize,
    format16,
    saturate,
    wake_samples,
)
from .power import WindowPower, issued_before_wake, window_power
from .records import (
    Record,
    aperture_exists,
    aperture_extent,
    cosine_for,
    delay_bound_record,
    delay_range_holds,
    direction_degrees,
    frame_table_bytes,
    make_record,
    nearest_transmit,
    sector_frame,
    sector_record,
    sector_transmits,
    sine_value,
    spread_holds,
    spread_record,
    spread_samples,
    transmit_degrees,
    validate,
)
from .schedule import (
    NEVER_WAKE,
    RECORD_LEAD,
    WAKE_PERIOD,
    first_samples,
    recorded_words,
    resume_point,
    resume_points,
    wake_schedule,
    word_period,
    write_periods,
)
from .scatterers import Scatterer, afe_lanes, element_positions, element_rf, pack_beats, unpack_beats
