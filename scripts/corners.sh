# build corners: name and sea_top parameters
# CAPACITY WAYS BANKS PORTS MSHRS STRIDE_ENGINES WALKERS DEVICE_MEM
declare -A SEA_CORNERS=(
  [h_small]="65536 4 1 1 8 4 1 0"
  [h_default]="524288 8 4 4 96 16 4 0"
  [h_large]="2097152 16 8 8 128 32 8 0"
  [h_m8]="524288 8 4 4 8 16 4 0"
  [h_b8m8]="524288 8 8 4 8 16 4 0"
  [h_b8p8m8]="524288 8 8 8 8 16 4 0"
  [h_pnr]="65536 4 2 2 8 4 1 0"
  [d_pnr]="65536 4 2 2 8 4 1 1"
  [d_small]="65536 4 1 1 8 4 1 1"
  [d_default]="524288 8 4 4 96 16 4 1"
  [d_large]="2097152 16 8 8 128 32 8 1"
)

sea_corner_params() {
  local names=(CAPACITY WAYS BANKS PORTS MSHRS STRIDE_ENGINES WALKERS DEVICE_MEM)
  local values
  read -r -a values <<< "${SEA_CORNERS[$1]}"
  local i
  for i in "${!names[@]}"; do
    printf -- '-G%s=%s ' "${names[$i]}" "${values[$i]}"
  done
}
