# ============================================================================
# equiv_start.il
# Unproven register pair, equal at power-up
# ============================================================================

module \$equiv
  wire input 1 \A
  wire input 2 \B
  wire output 3 \Y
  wire $same
  wire $first
  wire $later
  wire $start

  cell $eq $compare
    parameter \A_SIGNED 0
    parameter \B_SIGNED 0
    parameter \A_WIDTH 1
    parameter \B_WIDTH 1
    parameter \Y_WIDTH 1
    connect \A \A
    connect \B \B
    connect \Y $same
  end

  cell $assert $check
    connect \A $same
    connect \EN 1'1
  end

  # Both copies power up with the same contents
  cell $initstate $power_up
    connect \Y $first
  end

  cell $not $invert
    parameter \A_SIGNED 0
    parameter \A_WIDTH 1
    parameter \Y_WIDTH 1
    connect \A $first
    connect \Y $later
  end

  cell $logic_or $either
    parameter \A_SIGNED 0
    parameter \B_SIGNED 0
    parameter \A_WIDTH 1
    parameter \B_WIDTH 1
    parameter \Y_WIDTH 1
    connect \A $same
    connect \B $later
    connect \Y $start
  end

  cell $assume $equal_start
    connect \A $start
    connect \EN 1'1
  end

  connect \Y \A
end
