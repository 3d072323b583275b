pedestal_k12_TOP = dky_pedestal_tracker
pedestal_k12_SV = $(pedestal_SV)
pedestal_k12_CPP = $(pedestal_CPP)
pedestal_k12_RUN = $(pedestal_k12_BIN) +part=accuracy_k12
