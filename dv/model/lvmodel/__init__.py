# Levee-TDOA reference model
