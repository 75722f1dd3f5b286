# Processor time of a shell's children
# Source this file and call child_cpu after the children have ended. It sets child_cpu_s.

# Set child_cpu_s to the user and system time of the children in whole seconds
child_cpu() {
  local file
  # Call times in this shell, because a subshell starts with no child times
  file=$(mktemp)
  times >"$file"
  child_cpu_s=$(awk 'NR == 2 { split($1, u, /[ms]/); split($2, s, /[ms]/); printf "%d", u[1] * 60 + u[2] + s[1] * 60 + s[2] + 0.5 }' "$file")
  rm -f "$file"
}
